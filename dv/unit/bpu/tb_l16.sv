module tb;
  import lup_pkg::*;
  import lup_model_pkg::*;

  localparam int unsigned UnitIndex = 2;
  localparam int unsigned OtherIndex = 1;
  localparam int unsigned PeriodBudget = 900;
  localparam int unsigned TermsBudget = 880;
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
    .Cfg  (CfgL16),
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
  bit stat_seen;
  stat_inc_t got_stat;
  longint unsigned sof_cycle;
  longint unsigned terms_cycle;
  slot_t expect_slot;
  group_t expect_group;
  bit building;
  bit busy_now;

  always @(posedge clk) begin
    if (rst_n) begin
      if (out.row_valid) begin
        if (rows_seen >= Antennas) begin
          $error("more than %0d W rows", Antennas);
          errors++;
        end else begin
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
      if (mx.valid && mx.sof && mx.bpu == BpuIdxWidth'(UnitIndex)) building = 1'b1;
    end
  end

  // Y frames on the lane path all the time, aimed at the unit's index, which it must ignore
  bit lane_noise = 1'b0;

  always @(posedge clk) begin
    lane_beat_t beat;
    beat = '0;
    if (lane_noise) begin
      beat.valid = 1'b1;
      beat.sof = cycle % Antennas == 0;
      beat.eof = cycle % Antennas == Antennas - 1;
      beat.tag.kind = cycle[8] ? FrameY : FrameH;
      beat.tag.bpu_lo = BpuIdxWidth'(UnitIndex);
      beat.tag.bpu_lo_valid = 1'b1;
      beat.tag.bpu_hi = BpuIdxWidth'(UnitIndex);
      beat.tag.bpu_hi_valid = 1'b1;
      for (int l = 0; l < Lanes; l++) beat.data[l] = 32'($urandom);
    end
    lane <= beat;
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

  // one H frame on the matrix port
  task automatic send_frame(input plane_t hr, input plane_t hi, input int unsigned index,
                            input slot_t slot, input group_t group);
    for (int b = 0; b < Antennas; b++) begin
      mx_beat_t beat;
      beat = '0;
      beat.valid = 1'b1;
      beat.sof = b == 0;
      beat.eof = b == Antennas - 1;
      beat.bpu = BpuIdxWidth'(index);
      beat.slot = slot;
      beat.group = group;
      for (int u = 0; u < Users; u++) begin
        beat.row[u].re = hr[b][u];
        beat.row[u].im = hi[b][u];
      end
      mx <= beat;
      @(posedge clk);
      if (b == 0 && index == UnitIndex) sof_cycle = cycle;
    end
    mx <= '0;
  endtask

  // a frame for another unit, with random rows
  task automatic send_foreign(input slot_t slot);
    plane_t hr;
    plane_t hi;
    foreach (hr[b, u]) begin
      hr[b][u] = shortint'($urandom);
      hi[b][u] = shortint'($urandom);
    end
    send_frame(hr, hi, OtherIndex, slot, group_t'($urandom));
  endtask

  // One matrix: the frame goes out at once, the outputs are checked as soon as the terms are
  // out, and the task returns in the cycle after done, so the next call follows back to back.
  // With foreign set, a frame for another unit passes on the port while the unit builds.
  task automatic run_case(input string label, input int users, input int unsigned noise_var,
                          input plane_t hr, input plane_t hi, input slot_t slot,
                          input int free_delay, input bit regular, input bit foreign,
                          output longint unsigned first_row);
    shortint wr[Antennas][Users];
    shortint wi[Antennas][Users];
    int unsigned inv_bias[Users];
    int unsigned sinr[Users];
    int sat;
    int floors;
    int unsigned model_inv_bias[Users];
    int unsigned model_sinr[Users];
    int model_bias_sat;
    int mismatches = 0;
    longint unsigned start;
    group_t group = group_t'($urandom);

    job_ctx[slot] = '0;
    job_ctx[slot].valid = 1'b1;
    job_ctx[slot].users = UserCntWidth'(users);
    job_ctx[slot].noise_var = noise_var;
    job_ctx[slot^1].users = UserCntWidth'($urandom_range(Users));
    job_ctx[slot^1].noise_var = 32'($urandom);

    model.bpu(users, noise_var, hr, hi, wr, wi, inv_bias, sinr, sat, floors);
    model.bias_engine(users, wr, wi, hr, hi, model_inv_bias, model_sinr, model_bias_sat);

    rows_seen = 0;
    terms_seen = 1'b0;
    stat_seen = 1'b0;
    expect_slot = slot;
    expect_group = group;
    w_free <= free_delay == 0;

    fork
      send_frame(hr, hi, UnitIndex, slot, group);
      begin
        if (free_delay > 0) begin
          repeat (free_delay) @(posedge clk);
          w_free <= 1'b1;
        end
      end
      begin
        if (foreign) begin
          repeat (Antennas + 40) @(posedge clk);
          send_foreign(slot ^ 1);
        end
      end
    join_none
    // the terms are taken at the edge, and the monitor has stored them by the falling edge
    start = cycle;
    forever begin
      @(posedge clk);
      if (out.terms_valid || cycle - start >= TimeoutCycles) break;
    end
    @(negedge clk);
    wait fork;
    first_row = sof_cycle;
    if (!terms_seen) begin
      $error("%s: no terms after %0d cycles", label, TimeoutCycles);
      errors++;
      return;
    end

    // every W row and term bit-exact against the reference model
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
    for (int u = 0; u < Users; u++) begin
      checks += 2;
      if (got_terms[u].inv_bias != TermWidth'(inv_bias[u]) || got_terms[u].sinr != SinrWidth'(sinr[u])
          || sinr[u] >= (1 << SinrWidth)) begin
        $error("%s: user %0d terms inv_bias %0d sinr %0d, model %0d %0d", label, u,
               got_terms[u].inv_bias, got_terms[u].sinr, inv_bias[u], sinr[u]);
        mismatches++;
      end
      if (model_inv_bias[u] != inv_bias[u] || model_sinr[u] != sinr[u]) begin
        $error("%s: user %0d bias engine of the model alone gives %0d %0d", label, u,
               model_inv_bias[u], model_sinr[u]);
        mismatches++;
      end
      if (u >= users && (got_terms[u].inv_bias != '0 || got_terms[u].sinr != '0)) begin
        $error("%s: padded user %0d has nonzero terms", label, u);
        mismatches++;
      end
    end
    checks += 2;
    if (!stat_seen || got_stat.slot != slot || got_stat.saturations != StatIncWidth'(sat)
        || got_stat.floors != StatIncWidth'(floors) || got_stat.gated != '0) begin
      $error("%s: stat seen %0d slot %0d saturations %0d floors %0d, model %0d %0d", label,
             stat_seen, got_stat.slot, got_stat.saturations, got_stat.floors, sat, floors);
      mismatches++;
    end
    checks++;
    if (terms_cycle - sof_cycle > TermsBudget + free_delay) begin
      $error("%s: %0d cycles from the first H row to the terms, budget %0d", label,
             terms_cycle - sof_cycle, TermsBudget);
      mismatches++;
    end

    // W against double precision, regular channels only
    if (regular) begin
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
    end

    $display(
        "%s: users %0d N0 %0d, %0d cycles to the terms, %0d saturations, %0d floors, %0d mismatches",
        label, users, noise_var, terms_cycle - sof_cycle, got_stat.saturations, got_stat.floors,
        mismatches);
    errors += mismatches;
  endtask

  initial begin
    plane_t hr;
    plane_t hi;
    int seed;
    longint unsigned first_row;
    longint unsigned previous_row;
    longint unsigned terms_figure;
    longint unsigned period_figure;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model = new(1'b1);
    mx = '0;
    job_ctx = '0;
    w_free = 1'b1;
    building = 1'b0;
    expect_slot = '0;
    expect_group = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    lane_noise = 1'b1;

    // back-to-back frames at full load: the cycle figures of the budget
    random_channel(Users, NominalRms, hr, hi);
    run_case("sixteen users 20 dB", Users, noise_for(20.0), hr, hi, 0, 0, 1'b1, 1'b0, first_row);
    terms_figure = terms_cycle - first_row;
    previous_row = first_row;
    random_channel(Users, NominalRms, hr, hi);
    run_case("sixteen users 30 dB back to back", Users, noise_for(30.0), hr, hi, 1, 0, 1'b1, 1'b1,
             first_row);
    period_figure = first_row - previous_row;
    previous_row  = first_row;
    random_channel(9, NominalRms, hr, hi);
    run_case("nine users 15 dB back to back", 9, noise_for(15.0), hr, hi, 0, 0, 1'b1, 1'b0,
             first_row);
    if (first_row - previous_row > period_figure) period_figure = first_row - previous_row;
    $display("cycles from the first H row to the terms: %0d (budget %0d)", terms_figure,
             TermsBudget);
    $display("cycles from the first H row to the next frame's first row: %0d (budget %0d)",
             period_figure, PeriodBudget);
    checks++;
    if (period_figure > PeriodBudget) begin
      $error("unit period %0d cycles, budget %0d", period_figure, PeriodBudget);
      errors++;
    end

    // user counts from 1 to 16 at random levels and noise
    random_channel(1, NominalRms, hr, hi);
    run_case("one user 10 dB", 1, noise_for(10.0), hr, hi, 1, 0, 1'b1, 1'b0, first_row);
    for (int t = 0; t < 5; t++) begin
      automatic int users = 2 + int'($urandom_range(Users - 2));
      random_channel(users, NominalRms * (0.5 + real'($urandom_range(100)) / 100.0), hr, hi);
      run_case($sformatf("random %0d", t), users, noise_for(real'($urandom_range(30))), hr, hi,
               slot_t'($urandom), 0, 1'b1, 1'($urandom), first_row);
    end

    // gaps and frames for other units between matrices
    repeat (37) @(posedge clk);
    send_foreign(0);
    repeat (5) @(posedge clk);
    random_channel(Users, NominalRms, hr, hi);
    run_case("sixteen users after a foreign frame", Users, noise_for(25.0), hr, hi, 1, 0, 1'b1,
             1'b0, first_row);

    // W buffer not free at first
    random_channel(12, NominalRms, hr, hi);
    run_case("w_free late", 12, noise_for(15.0), hr, hi, 0, 900, 1'b1, 1'b0, first_row);

    // two users on one beam without noise among 16: a pivot floors and the pair clips
    random_channel(Users, NominalRms, hr, hi);
    for (int b = 0; b < Antennas; b++) begin
      hr[b][11] = hr[b][4];
      hi[b][11] = hi[b][4];
    end
    run_case("rank deficient among sixteen", Users, 0, hr, hi, 1, 0, 1'b0, 1'b0, first_row);

    // a pair on one beam at half and full gain, with opposite signs
    random_channel(Users, NominalRms, hr, hi);
    for (int b = 0; b < Antennas; b++) begin
      hr[b][2] = -(hr[b][14] >>> 1);
      hi[b][2] = -(hi[b][14] >>> 1);
    end
    run_case("scaled pair among sixteen", Users, 0, hr, hi, 0, 0, 1'b0, 1'b0, first_row);

    // the same pair among nine users
    random_channel(9, NominalRms, hr, hi);
    for (int b = 0; b < Antennas; b++) begin
      hr[b][8] = hr[b][0];
      hi[b][8] = hi[b][0];
    end
    run_case("rank deficient among nine", 9, 0, hr, hi, 0, 0, 1'b0, 1'b0, first_row);

    // full-scale entries, including the most negative value
    for (int b = 0; b < Antennas; b++) begin
      for (int u = 0; u < Users; u++) begin
        hr[b][u] = shortint'($urandom);
        hi[b][u] = (b + u) % 7 == 0 ? -16'sd32768 : shortint'($urandom);
      end
    end
    run_case("full scale", Users, 0, hr, hi, 1, 0, 1'b0, 1'b0, first_row);

    // every entry saturates at the load, more events in one cycle than 8 bits hold
    for (int b = 0; b < Antennas; b++) begin
      for (int u = 0; u < Users; u++) begin
        hr[b][u] = (u % 2) ? 16'sd32767 : -16'sd32768;
        hi[b][u] = -16'sd32768;
      end
    end
    run_case("full scale constant", Users, 32'hffff_ffff, hr, hi, 0, 0, 1'b0, 1'b0, first_row);

    // Users 7 degrees apart in phase at full scale: both parts of every entry saturate at the
    // load, 256 events in one cycle
    for (int b = 0; b < Antennas; b++) begin
      for (int u = 0; u < Users; u++) begin
        hr[b][u] = to_s16(32767.0 * $cos(real'(7 * u) * 3.14159265358979 / 180.0));
        hi[b][u] = to_s16(32767.0 * $sin(real'(7 * u) * 3.14159265358979 / 180.0));
      end
    end
    run_case("full scale, users apart in phase", Users, 0, hr, hi, 1, 0, 1'b0, 1'b0, first_row);

    // the constant entries with nine active users, whose padded users must not count
    for (int b = 0; b < Antennas; b++) begin
      for (int u = 0; u < Users; u++) begin
        hr[b][u] = (u % 2) ? 16'sd32767 : -16'sd32768;
        hi[b][u] = -16'sd32768;
      end
    end
    for (int b = 0; b < Antennas; b++) begin
      for (int u = 9; u < Users; u++) begin
        hr[b][u] = 0;
        hi[b][u] = 0;
      end
    end
    run_case("full scale constant, nine users", 9, 32'hffff_ffff, hr, hi, 1, 0, 1'b0, 1'b0,
             first_row);

    // zero channel with zero noise: every pivot of an active user floors
    foreach (hr[b, u]) begin
      hr[b][u] = 0;
      hi[b][u] = 0;
    end
    run_case("zero channel", 13, 0, hr, hi, 0, 0, 1'b0, 1'b0, first_row);

    // a noise variance of 1024 puts the pivot exactly on the floor, which is not floored
    run_case("pivot on the floor", Users, 1024, hr, hi, 1, 0, 1'b0, 1'b0, first_row);

    repeat (8) @(posedge clk);
    if (errors == 0) $display("TEST PASSED: %0d checks", checks);
    else $fatal(1, "FAIL: %0d errors in %0d checks", errors, checks);
    $finish;
  end

  // no output row while done is high
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !out.row_valid);

endmodule
