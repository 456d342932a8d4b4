  localparam int unsigned UnitIndex = 2;
  localparam int unsigned OtherIndex = 1;
  localparam int unsigned TimeoutCycles = 5000;
  localparam real NominalRms = 512.0;

  // W (LSB 2^-8) against double-precision LMMSE, relative Frobenius error of a regular channel
  localparam real WTolerance = 1.0 / 256.0;

  typedef shortint plane_t[Antennas][Users];

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  job_ctx_array_t job_ctx;
  lane_beat_t lane;
  mx_beat_t mx;
  logic w_free;
  bpu_out_t out;
  logic done;
  logic [Slots-1:0] busy;
  stat_inc_t stat;

  lup_bpu #(
    .Cfg  (Cfg),
    .Index(UnitIndex)
  ) dut (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .job_ctx_i(job_ctx),
    .lane_i   (lane),
    .mx_i     (mx),
    .w_free_i (w_free),
    .out_o    (out),
    .done_o   (done),
    .busy_o   (busy),
    .stat_o   (stat)
  );

  always #1 clk = ~clk;

  lup_ref_model model;
  int errors = 0;
  int checks = 0;
  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // outputs of the matrix in progress
  shortint got_wr[Antennas][Users];
  shortint got_wi[Antennas][Users];
  int rows_seen;
  bit terms_seen;
  term_t got_terms[Users];
  soft_terms_t got_soft;
  bit stat_seen;
  stat_inc_t got_stat;
  longint unsigned terms_cycle;
  longint unsigned first_w_cycle;
  slot_t expect_slot;
  group_t expect_group;
  bit building;
  bit busy_now;

  // an H frame on the lane path for this unit, in either half
  function automatic bit lane_frame_starts(lane_beat_t beat);
    bit aimed;
    aimed = beat.tag.bpu_lo_valid && beat.tag.bpu_lo == BpuIdxWidth'(UnitIndex)
         || beat.tag.bpu_hi_valid && beat.tag.bpu_hi == BpuIdxWidth'(UnitIndex);
    return beat.valid && beat.sof && beat.tag.kind == FrameH && aimed;
  endfunction

  function automatic bit mx_frame_starts(mx_beat_t beat);
    return beat.valid && beat.sof && beat.bpu == BpuIdxWidth'(UnitIndex);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (out.row_valid) begin
        if (rows_seen >= Antennas) begin
          $error("more than %0d W rows", Antennas);
          errors++;
        end else begin
          if (rows_seen == 0) first_w_cycle = cycle;
          for (int u = 0; u < Users; u++) begin
            got_wr[rows_seen][u] = out.row[u].re;
            got_wi[rows_seen][u] = out.row[u].im;
          end
        end
        if (out.slot != expect_slot || out.group != expect_group) begin
          $error("row tagged slot %0d group %0d, expected %0d %0d", out.slot, out.group,
                 expect_slot, expect_group);
          errors++;
        end
        if (terms_seen) begin
          $error("W row after the terms");
          errors++;
        end
        rows_seen++;
      end
      if (out.terms_valid) begin
        if (rows_seen != Antennas) begin
          $error("terms after %0d rows", rows_seen);
          errors++;
        end
        if (terms_seen) begin
          $error("second terms pulse");
          errors++;
        end
        terms_seen  = 1'b1;
        terms_cycle = cycle;
        for (int u = 0; u < Users; u++) got_terms[u] = out.terms[u];
        got_soft = out.soft_terms;
        if (!done) begin
          $error("terms without done");
          errors++;
        end
      end
      if (done && !out.terms_valid) begin
        $error("done without terms");
        errors++;
      end
      if (stat.valid) begin
        stat_seen = 1'b1;
        got_stat  = stat;
      end
      // busy from the cycle after the first row up to done
      busy_now = building && !done;
      if (busy != (busy_now ? Slots'(1) << expect_slot : '0)) begin
        $error("busy %b, expected %0d for slot %0d", busy, busy_now, expect_slot);
        errors++;
      end
      if (done) building = 1'b0;
      if (Cfg.matrix_port ? mx_frame_starts(mx) : lane_frame_starts(lane)) building = 1'b1;
    end
  end

  // channel generation
  function automatic real gauss();
    real u1 = (real'($urandom) + 1.0) / 4294967297.0;
    real u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * 3.14159265358979 * u2);
  endfunction

  function automatic shortint to_s16(real v);
    if (v > 32767.0) return 16'sd32767;
    if (v < -32768.0) return -16'sd32768;
    return shortint'($rtoi(v < 0.0 ? v - 0.5 : v + 0.5));
  endfunction

  function automatic void random_channel(input int users, input real rms, output plane_t hr,
                                         output plane_t hi);
    for (int b = 0; b < Antennas; b++) begin
      for (int u = 0; u < Users; u++) begin
        hr[b][u] = u < users ? to_s16(gauss() * rms / $sqrt(2.0)) : 16'sd0;
        hi[b][u] = u < users ? to_s16(gauss() * rms / $sqrt(2.0)) : 16'sd0;
      end
    end
  endfunction

  // full-scale entries, including the most negative value
  function automatic void full_scale_channel(output plane_t hr, output plane_t hi);
    for (int b = 0; b < Antennas; b++) begin
      for (int u = 0; u < Users; u++) begin
        hr[b][u] = shortint'($urandom);
        hi[b][u] = (b + u) % 7 == 0 ? -16'sd32768 : shortint'($urandom);
      end
    end
  endfunction

  // every entry saturates at the load
  function automatic void constant_channel(output plane_t hr, output plane_t hi);
    for (int b = 0; b < Antennas; b++) begin
      for (int u = 0; u < Users; u++) begin
        hr[b][u] = (u % 2) ? 16'sd32767 : -16'sd32768;
        hi[b][u] = -16'sd32768;
      end
    end
  endfunction

  function automatic void zero_channel(output plane_t hr, output plane_t hi);
    foreach (hr[b, u]) begin
      hr[b][u] = 0;
      hi[b][u] = 0;
    end
  endfunction

  // user to on the beam of user from
  function automatic void same_beam(inout plane_t hr, inout plane_t hi, input int to,
                                    input int from);
    for (int b = 0; b < Antennas; b++) begin
      hr[b][to] = hr[b][from];
      hi[b][to] = hi[b][from];
    end
  endfunction

  function automatic void zero_column(inout plane_t hr, inout plane_t hi, input int column);
    for (int b = 0; b < Antennas; b++) begin
      hr[b][column] = 0;
      hi[b][column] = 0;
    end
  endfunction

  function automatic void scale_column(inout plane_t hr, inout plane_t hi, input int column,
                                       input real gain);
    for (int b = 0; b < Antennas; b++) begin
      hr[b][column] = to_s16(real'(hr[b][column]) * gain);
      hi[b][column] = to_s16(real'(hi[b][column]) * gain);
    end
  endfunction

  // N0 of a per-antenna SNR at the nominal level, LSB 2^-30
  function automatic int unsigned noise_for(real snr_db);
    return $unsigned($rtoi(NominalRms * NominalRms / (10.0 ** (snr_db / 10.0))));
  endfunction

  // double-precision LMMSE, W = (H^H H + N0 I)^-1 H^H, transposed to rows per antenna
  task automatic lmmse(input int users, input plane_t hr, input plane_t hi, input real n0,
                       output real wr[Antennas][Users], output real wi[Antennas][Users]);
    real ar[Users][2*Users];
    real ai[Users][2*Users];
    for (int i = 0; i < users; i++) begin
      for (int j = 0; j < 2 * users; j++) begin
        ar[i][j] = 0.0;
        ai[i][j] = 0.0;
      end
      for (int j = 0; j < users; j++) begin
        for (int b = 0; b < Antennas; b++) begin
          real xr = real'(hr[b][i]) / 32768.0;
          real xi = -real'(hi[b][i]) / 32768.0;
          real yr = real'(hr[b][j]) / 32768.0;
          real yi = real'(hi[b][j]) / 32768.0;
          ar[i][j] += xr * yr - xi * yi;
          ai[i][j] += xr * yi + xi * yr;
        end
      end
      ar[i][i] += n0;
      ar[i][users+i] = 1.0;
    end
    // Gauss-Jordan on the Hermitian positive-definite matrix, no pivoting needed
    for (int k = 0; k < users; k++) begin
      real pr = ar[k][k];
      real pi = ai[k][k];
      real mag = pr * pr + pi * pi;
      for (int j = 0; j < 2 * users; j++) begin
        real vr = ar[k][j];
        real vi = ai[k][j];
        ar[k][j] = (vr * pr + vi * pi) / mag;
        ai[k][j] = (vi * pr - vr * pi) / mag;
      end
      for (int i = 0; i < users; i++) begin
        real fr;
        real fi;
        if (i == k) continue;
        fr = ar[i][k];
        fi = ai[i][k];
        for (int j = 0; j < 2 * users; j++) begin
          ar[i][j] -= fr * ar[k][j] - fi * ai[k][j];
          ai[i][j] -= fr * ai[k][j] + fi * ar[k][j];
        end
      end
    end
    for (int b = 0; b < Antennas; b++) begin
      for (int u = 0; u < Users; u++) begin
        wr[b][u] = 0.0;
        wi[b][u] = 0.0;
        if (u >= users) continue;
        for (int j = 0; j < users; j++) begin
          real xr = real'(hr[b][j]) / 32768.0;
          real xi = -real'(hi[b][j]) / 32768.0;
          wr[b][u] += ar[u][users+j] * xr - ai[u][users+j] * xi;
          wi[b][u] += ar[u][users+j] * xi + ai[u][users+j] * xr;
        end
      end
    end
  endtask

  // one job context for the matrix, and noise in the other slot
  function automatic void set_context(slot_t slot, int users, int columns, int unsigned noise_var,
                                      int other_users);
    job_ctx[slot].valid = 1'b1;
    job_ctx[slot].users = UserCntWidth'(users);
    job_ctx[slot].columns = UserCntWidth'(columns);
    job_ctx[slot].noise_var = noise_var;
    job_ctx[slot^1].users = UserCntWidth'(other_users);
    job_ctx[slot^1].columns = UserCntWidth'(other_users);
    job_ctx[slot^1].noise_var = 32'($urandom);
    // without soft input every column's loading is N0
    for (int c = 0; c < Users; c++) begin
      job_ctx[slot].loading[c] = LoadWidth'(noise_var);
      job_ctx[slot^1].loading[c] = LoadWidth'(job_ctx[slot^1].noise_var);
    end
  endfunction

  function automatic void expect_matrix(slot_t slot, group_t group);
    rows_seen = 0;
    terms_seen = 1'b0;
    stat_seen = 1'b0;
    expect_slot = slot;
    expect_group = group;
  endfunction

  // every W row bit-exact against the reference model
  function automatic void check_rows(string label, shortint wr[Antennas][Users],
                                     shortint wi[Antennas][Users], inout int mismatches);
    for (int b = 0; b < Antennas; b++) begin
      for (int u = 0; u < Users; u++) begin
        checks++;
        if (got_wr[b][u] != wr[b][u] || got_wi[b][u] != wi[b][u]) begin
          if (mismatches < 8) begin
            $error("%s: W[%0d][%0d] = (%0d, %0d), model (%0d, %0d)", label, b, u, got_wr[b][u],
                   got_wi[b][u], wr[b][u], wi[b][u]);
          end
          mismatches++;
        end
      end
    end
  endfunction

  function automatic void check_terms(string label, int u, int unsigned inv_bias, int unsigned sinr,
                                      inout int mismatches);
    if (got_terms[u].inv_bias != TermWidth'(inv_bias) || got_terms[u].sinr != SinrWidth'(sinr)
        || sinr >= (1 << SinrWidth)) begin
      $error("%s: user %0d terms inv_bias %0d sinr %0d, model %0d %0d", label, u,
             got_terms[u].inv_bias, got_terms[u].sinr, inv_bias, sinr);
      mismatches++;
    end
  endfunction

  function automatic void check_model(string label, shortint wr[Antennas][Users],
                                      shortint wi[Antennas][Users], int unsigned inv_bias[Users],
                                      int unsigned sinr[Users], inout int mismatches);
    check_rows(label, wr, wi, mismatches);
    for (int u = 0; u < Users; u++) begin
      checks += 2;
      check_terms(label, u, inv_bias[u], sinr[u], mismatches);
    end
  endfunction

  function automatic void check_stat(string label, slot_t slot, int sat, int floors,
                                     inout int mismatches);
    checks += 2;
    if (!stat_seen || got_stat.slot != slot || got_stat.saturations != StatIncWidth'(sat)
        || got_stat.floors != StatIncWidth'(floors) || got_stat.gated != '0) begin
      $error("%s: stat seen %0d slot %0d saturations %0d floors %0d, model %0d %0d", label,
             stat_seen, got_stat.slot, got_stat.saturations, got_stat.floors, sat, floors);
      mismatches++;
    end
  endfunction

  function automatic bit terms_missing(string label);
    if (terms_seen) return 1'b0;
    $error("%s: no terms after %0d cycles", label, TimeoutCycles);
    errors++;
    return 1'b1;
  endfunction

  function automatic void check_latency(string label, longint unsigned first_row, int limit,
                                        int free_delay, inout int mismatches);
    checks++;
    if (terms_cycle - first_row > limit + free_delay) begin
      $error("%s: %0d cycles from the first H row to the terms, limit %0d", label,
             terms_cycle - first_row, limit);
      mismatches++;
    end
  endfunction

  // plain schedule, from the first plain matrix
  bit plain_seen;
  longint unsigned plain_rows_at;
  longint unsigned plain_terms_span;

  // A plain matrix takes exactly ScheduleCycles to the terms, whatever its users and columns, and
  // every plain matrix puts out its first W row in the same cycle of the schedule.
  function automatic void check_plain_schedule(string label, longint unsigned first_row,
                                               inout int mismatches);
    checks += 2;
    if (terms_cycle - first_row != ScheduleCycles) begin
      $error("%s: %0d cycles from the first H row to the terms, expected %0d", label,
             terms_cycle - first_row, ScheduleCycles);
      mismatches++;
    end
    if (!plain_seen) begin
      plain_seen = 1'b1;
      plain_rows_at = first_w_cycle - first_row;
      plain_terms_span = terms_cycle - first_w_cycle;
    end else if (first_w_cycle - first_row != plain_rows_at) begin
      $error("%s: first W row %0d cycles after the first H row, %0d in the first plain matrix",
             label, first_w_cycle - first_row, plain_rows_at);
      mismatches++;
    end
  endfunction

  // the late and soft-input schedules are compared with the first plain matrix
  function automatic bit plain_schedule_known(string label, inout int mismatches);
    if (!plain_seen) begin
      $error("%s: no plain matrix before to compare the schedule with", label);
      mismatches++;
    end
    return plain_seen;
  endfunction

  // a late w_free delays the W rows only, and the terms follow them as in a plain matrix
  function automatic void check_late_schedule(string label, inout int mismatches);
    checks++;
    if (!plain_schedule_known(label, mismatches)) return;
    if (terms_cycle - first_w_cycle != plain_terms_span) begin
      $error("%s: terms %0d cycles after the first W row, %0d in a plain matrix", label,
             terms_cycle - first_w_cycle, plain_terms_span);
      mismatches++;
    end
  endfunction

  // soft-input schedule, from the first soft-input matrix
  bit soft_seen;
  longint unsigned noise_delay;

  // Both substitutions of a soft-input matrix are C cycles longer, so its W rows come exactly C
  // cycles later than a plain matrix's. Its terms wait for the noise terms as well, which follow
  // the last unit column by a delay that the specification leaves open. The first soft-input
  // matrix gives that delay, and every later one takes the later of the two.
  function automatic void check_soft_schedule(string label, longint unsigned first_row, int columns,
                                              inout int mismatches);
    longint unsigned span = terms_cycle - first_w_cycle;
    longint unsigned expected;
    checks += 2;
    if (!plain_schedule_known(label, mismatches)) return;
    if (first_w_cycle - first_row != plain_rows_at + columns) begin
      $error("%s: first W row %0d cycles after the first H row, expected %0d (%0d columns)", label,
             first_w_cycle - first_row, plain_rows_at + columns, columns);
      mismatches++;
    end
    if (!soft_seen) begin
      soft_seen   = 1'b1;
      noise_delay = span - columns;
      if (span <= plain_terms_span) begin
        $error("%s: terms %0d cycles after the first W row, not later than in a plain matrix",
               label, span);
        mismatches++;
      end
      return;
    end
    expected = noise_delay + columns > plain_terms_span ? noise_delay + columns : plain_terms_span;
    if (span != expected) begin
      $error("%s: terms %0d cycles after the first W row, expected %0d (%0d columns)", label, span,
             expected, columns);
      mismatches++;
    end
  endfunction

  // W against double precision, regular channels only
  task automatic check_lmmse(string label, int users, int unsigned noise_var, plane_t hr,
                             plane_t hi, inout int mismatches);
    real ref_wr[Antennas][Users];
    real ref_wi[Antennas][Users];
    real err_energy = 0.0;
    real ref_energy = 0.0;
    lmmse(users, hr, hi, real'(noise_var) / 1073741824.0, ref_wr, ref_wi);
    for (int b = 0; b < Antennas; b++) begin
      for (int u = 0; u < Users; u++) begin
        err_energy += (real'(got_wr[b][u]) / 256.0 - ref_wr[b][u]) ** 2
                    + (real'(got_wi[b][u]) / 256.0 - ref_wi[b][u]) ** 2;
        ref_energy += ref_wr[b][u] ** 2 + ref_wi[b][u] ** 2;
      end
    end
    checks++;
    if ($sqrt(err_energy / ref_energy) > WTolerance) begin
      $error("%s: W off double-precision LMMSE by %e (tolerance %e)", label,
             $sqrt(err_energy / ref_energy), WTolerance);
      mismatches++;
    end
  endtask

  // a soft-input context: the precisions' loadings from the model, as the job engine gives them
  function automatic void set_soft_context(slot_t slot, int users, int columns,
                                           int unsigned noise_var, int unsigned precision[Users],
                                           output longint loadings[Users]);
    model.job_loadings(users, columns, noise_var, 1'b1, precision, loadings);
    job_ctx[slot].soft_input = 1'b1;
    for (int c = 0; c < Users; c++) job_ctx[slot].loading[c] = LoadWidth'(loadings[c]);
  endfunction

  // T block and noise term bit-exact against the reference model, zero outside the users
  function automatic void check_soft_terms(string label, shortint t_re[Users][Users],
                                           shortint t_im[Users][Users], int unsigned n[Users],
                                           inout int mismatches);
    for (int u = 0; u < Users; u++) begin
      checks++;
      if (got_soft.n[u] != NoiseTermWidth'(n[u])) begin
        $error("%s: n[%0d] = %0d, model %0d", label, u, got_soft.n[u], n[u]);
        mismatches++;
      end
      for (int j = 0; j < Users; j++) begin
        checks++;
        if (got_soft.t[u][j].re != TWidth'(t_re[u][j])
            || got_soft.t[u][j].im != TWidth'(t_im[u][j])) begin
          if (mismatches < 8) begin
            $error("%s: T[%0d][%0d] = (%0d, %0d), model (%0d, %0d)", label, u, j,
                   $signed(got_soft.t[u][j].re), $signed(got_soft.t[u][j].im), t_re[u][j],
                   t_im[u][j]);
          end
          mismatches++;
        end
      end
    end
  endfunction

  // a case built to floor a pivot must floor one
  function automatic void check_floored(string label);
    checks++;
    if (got_stat.floors == '0) begin
      $error("%s: no pivot floored", label);
      errors++;
    end
  endfunction

  // the columns whose pivot the model floored at its last basepoint, for its bias engine alone
  function automatic bit [Users-1:0] model_floored();
    bit [Users-1:0] floored;
    for (int j = 0; j < Users; j++) floored[j] = model.last_floor_add[j] != 0;
    return floored;
  endfunction

  // Columns 0 and 1 on line-of-sight steering vectors at the nominal level, with phase steps of
  // step and step + delta radians from one antenna to the next. The other columns are kept.
  function automatic void steering_pair(input real step, input real delta, inout plane_t hr,
                                        inout plane_t hi);
    for (int b = 0; b < Antennas; b++) begin
      for (int u = 0; u < 2; u++) begin
        real phase = real'(b) * (u == 1 ? step + delta : step);
        hr[b][u] = to_s16(NominalRms * $cos(phase));
        hi[b][u] = to_s16(NominalRms * $sin(phase));
      end
    end
  endfunction

  // The users that the model found unresolved at its last basepoint, which must have taken a zero
  // SINR term without soft input and the largest noise term with it. With expected set, the case
  // is built to leave at least one user unresolved. The model gives the users, the bench only
  // names them.
  function automatic void check_unresolved(string label, int users, bit soft_job, bit expected);
    string names = "";
    for (int u = 0; u < users; u++) begin
      if (!model.last_unresolved[u]) continue;
      names = {names, $sformatf(" %0d", u)};
      checks++;
      if (soft_job ? got_soft.n[u] != '1 : got_terms[u].sinr != '0) begin
        $error("%s: user %0d unresolved in the model, SINR term %0d noise term %0d", label, u,
               got_terms[u].sinr, got_soft.n[u]);
        errors++;
      end
    end
    checks++;
    if (expected && names == "") begin
      $error("%s: no user unresolved", label);
      errors++;
    end
    $display("%s: unresolved users:%s", label, names == "" ? " none" : names);
  endfunction

  // A soft-input user with a negative bias before the clamp, and no pivot floored, is resolved
  // and must keep its formula noise term. The bias comes from an interference vector close to the
  // user's channel and depends on the exact perturbation, so the model picks one from at most
  // NegativeBiasDraws random draws.
  localparam int unsigned NegativeBiasDraws = 100;
  localparam real NegativeBiasPerturbation = 0.0024;
  localparam int unsigned NegativeBiasNoise = 16;
  localparam int unsigned NegativeBiasPrecision = 60745;

  function automatic int negative_bias_channel(output plane_t hr, output plane_t hi,
                                               output int unsigned precision[Users]);
    shortint wr[Antennas][Users];
    shortint wi[Antennas][Users];
    int unsigned inv_bias[Users];
    int unsigned mu[Users];
    shortint t_re[Users][Users];
    shortint t_im[Users][Users];
    int unsigned n[Users];
    longint loadings[Users];
    int sat;
    int floors;
    real spread = NegativeBiasPerturbation * NominalRms / $sqrt(2.0);

    foreach (precision[u]) precision[u] = u == 0 ? NegativeBiasPrecision : 0;
    model.job_loadings(1, 2, NegativeBiasNoise, 1'b1, precision, loadings);
    for (int draw = 1; draw <= NegativeBiasDraws; draw++) begin
      random_channel(1, NominalRms, hr, hi);
      for (int b = 0; b < Antennas; b++) begin
        hr[b][1] = to_s16(real'(hr[b][0]) + gauss() * spread);
        hi[b][1] = to_s16(real'(hi[b][0]) + gauss() * spread);
      end
      model.bpu_soft(1, 2, NegativeBiasNoise, loadings, 1'b1, hr, hi, wr, wi, inv_bias, mu, t_re,
                     t_im, n, sat, floors);
      if (model.last_mu_raw[0] < 0 && !model.last_unresolved[0] && model_floored() == '0)
        return draw;
    end
    return 0;
  endfunction

  // the user found by negative_bias_channel() after its matrix has run
  function automatic void check_negative_bias(string label, int draws);
    checks += 3;
    if (draws == 0) begin
      $error("%s: no negative bias in %0d draws", label, NegativeBiasDraws);
      errors++;
      return;
    end
    if (model.last_mu_raw[0] >= 0 || model.last_unresolved[0]) begin
      $error("%s: model bias %0d, unresolved %0d after the run", label, model.last_mu_raw[0],
             model.last_unresolved[0]);
      errors++;
    end
    if (got_soft.n[0] == '1) begin
      $error("%s: user 0 resolved with bias %0d, but took the largest noise term", label,
             model.last_mu_raw[0]);
      errors++;
    end
    $display("%s: draw %0d, bias %0d, noise term %0d", label, draws, model.last_mu_raw[0],
             got_soft.n[0]);
  endfunction

  // precisions of the users, LSB 2^-8, from 1.0 to 255.996
  function automatic void random_precision(int users, output int unsigned precision[Users]);
    for (int u = 0; u < Users; u++) precision[u] = u < users ? $urandom_range(65535, 256) : 0;
  endfunction

  task automatic reset_unit();
    job_ctx = '0;
    w_free = 1'b1;
    building = 1'b0;
    expect_slot = '0;
    expect_group = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
  endtask

  function automatic void report();
    if (errors == 0) $display("TEST PASSED: %0d checks", checks);
    else $fatal(1, "FAIL: %0d errors in %0d checks", errors, checks);
  endfunction

  task automatic finish_bench();
    repeat (8) @(posedge clk);
    report();
    $finish;
  endtask

  // no output row while done is high
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !out.row_valid);
