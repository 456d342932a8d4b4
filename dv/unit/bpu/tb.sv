module tb;
  import lup_pkg::*;
  import lup_model_pkg::*;

  localparam int unsigned UnitIndex = 2;
  localparam int unsigned OtherIndex = 1;
  localparam int unsigned MaxCycles = 600;
  localparam int unsigned TimeoutCycles = 5000;
  localparam real NominalRms = 512.0;

  // W (LSB 2^-8) against double-precision LMMSE, relative Frobenius error of a regular channel
  localparam real WTolerance = 1.0 / 256.0;

  typedef shortint plane_t[Antennas][Users];

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  job_ctx_array_t job_ctx;
  lane_beat_t lane;
  logic w_free;
  bpu_out_t out;
  logic done;
  logic [Slots-1:0] busy;
  stat_inc_t stat;

  lup_bpu #(
    .Cfg  (CfgFr2),
    .Index(UnitIndex)
  ) dut (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .job_ctx_i(job_ctx),
    .lane_i   (lane),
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

  // collected outputs of one matrix
  shortint got_wr[Antennas][Users];
  shortint got_wi[Antennas][Users];
  int rows_seen;
  bit terms_seen;
  term_t got_terms[Users];
  bit stat_seen;
  stat_inc_t got_stat;
  longint unsigned first_row_cycle;
  longint unsigned terms_cycle;
  slot_t expect_slot;
  group_t expect_group;
  bit building;
  bit busy_now;
  bit aimed;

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
      aimed = lane.tag.bpu_lo_valid && lane.tag.bpu_lo == BpuIdxWidth'(UnitIndex)
           || lane.tag.bpu_hi_valid && lane.tag.bpu_hi == BpuIdxWidth'(UnitIndex);
      if (lane.valid && lane.sof && lane.tag.kind == FrameH && aimed) building = 1'b1;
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

  // The bench's own reading of the number format specification, section Bias engine, used
  // beside the reference model's bias engine on the model's W rows.
  function automatic longint rs(longint x, int k);
    if (k > 0) return (x + (longint'(1) <<< (k - 1))) >>> k;
    return x <<< (-k);
  endfunction

  function automatic void vp(input longint re, input longint im, output longint mre,
                             output longint mim, output int exp);
    exp = 0;
    while (exp < 7 && ((re >>> exp) < -2048 || (re >>> exp) > 2047 || (im >>> exp) < -2048
                       || (im >>> exp) > 2047))
    exp++;
    mre = re >>> exp;
    mim = im >>> exp;
  endfunction

  function automatic void recip(input longint x, output longint value, output int shift);
    longint den;
    longint n;
    longint seed;
    shift = 0;
    for (int b = 0; b < 16; b++) if (x[b]) shift = b;
    n = x <<< (15 - shift);
    den = 2 * ((n >> 7) & 255) + 513;
    seed = ((longint'(1) << 26) + den) / (2 * den);
    value = rs(seed * ((longint'(1) << 32) - n * seed), 24);
  endfunction

  function automatic void spec_terms(
      input int users, input plane_t wr, input plane_t wi, input plane_t hr, input plane_t hi,
      output int unsigned inv_bias[Users], output int unsigned sinr[Users], output int sat);
    sat = 0;
    for (int u = 0; u < Users; u++) begin
      longint mu_acc = 0;
      longint mu;
      longint t;
      longint tq;
      longint ib;
      int p;
      int pq;
      inv_bias[u] = 0;
      sinr[u] = 0;
      if (u >= users) continue;
      for (int b = 0; b < Antennas; b++) begin
        longint war, wai, har, hai;
        int ew, eh;
        vp(wr[b][u], wi[b][u], war, wai, ew);
        vp(hr[b][u], hi[b][u], har, hai, eh);
        mu_acc += (war * har - wai * hai) <<< (ew + eh);
      end
      mu = rs(mu_acc, 7);
      if (mu < 1) mu = 1;
      if (mu > 65535) mu = 65535;
      recip(mu, t, p);
      ib = rs(t, p - 5);
      if (ib > 65535) begin
        ib = 65535;
        sat++;
      end
      inv_bias[u] = 32'(ib);
      recip(65536 - mu, tq, pq);
      sinr[u] = 32'(rs(mu * tq, 17 + pq));
    end
  endfunction

  // one H frame aimed at the unit, with the other half of the lanes aimed elsewhere
  task automatic send_frame(input plane_t hr, input plane_t hi, input bit use_hi, input slot_t slot,
                            input group_t group);
    for (int b = 0; b < Antennas; b++) begin
      lane_beat_t beat;
      beat = '0;
      beat.valid = 1'b1;
      beat.sof = b == 0;
      beat.eof = b == Antennas - 1;
      beat.tag.kind = FrameH;
      beat.tag.slot = slot;
      beat.tag.group = group;
      beat.tag.lane_mask = '1;
      beat.tag.bpu_lo = BpuIdxWidth'(use_hi ? OtherIndex : UnitIndex);
      beat.tag.bpu_lo_valid = 1'b1;
      beat.tag.bpu_hi = BpuIdxWidth'(use_hi ? UnitIndex : OtherIndex);
      beat.tag.bpu_hi_valid = 1'b1;
      for (int u = 0; u < Users; u++) begin
        cplx16_t mine;
        cplx16_t other;
        mine.re = hr[b][u];
        mine.im = hi[b][u];
        other.re = 16'($urandom);
        other.im = 16'($urandom);
        beat.data[use_hi?Users+u : u] = mine;
        beat.data[use_hi?u : Users+u] = other;
      end
      lane <= beat;
      @(posedge clk);
    end
    lane <= '0;
  endtask

  // a Y frame and an H frame for other units, which the unit must ignore
  task automatic send_foreign();
    for (int b = 0; b < 2 * Antennas; b++) begin
      lane_beat_t beat;
      beat = '0;
      beat.valid = 1'b1;
      beat.sof = b % Antennas == 0;
      beat.eof = b % Antennas == Antennas - 1;
      beat.tag.kind = b < Antennas ? FrameY : FrameH;
      beat.tag.bpu_lo = BpuIdxWidth'(b < Antennas ? UnitIndex : OtherIndex);
      beat.tag.bpu_lo_valid = b < Antennas;
      beat.tag.bpu_hi = BpuIdxWidth'(UnitIndex);
      beat.tag.bpu_hi_valid = 1'b0;
      for (int l = 0; l < Lanes; l++) beat.data[l] = 32'($urandom);
      lane <= beat;
      @(posedge clk);
    end
    lane <= '0;
  endtask

  task automatic run_case(input string label, input int users, input int unsigned noise_var,
                          input plane_t hr, input plane_t hi, input bit use_hi, input slot_t slot,
                          input int free_delay, input bit regular);
    shortint wr[Antennas][Users];
    shortint wi[Antennas][Users];
    int unsigned inv_bias[Users];
    int unsigned sinr[Users];
    int sat;
    int floors;
    int unsigned spec_inv_bias[Users];
    int unsigned spec_sinr[Users];
    int unsigned model_inv_bias[Users];
    int unsigned model_sinr[Users];
    int spec_sat;
    int model_bias_sat;
    int mismatches = 0;
    longint unsigned start;
    group_t group = group_t'($urandom);

    for (int s = 0; s < Slots; s++) job_ctx[s] = '0;
    job_ctx[slot].valid = 1'b1;
    job_ctx[slot].users = UserCntWidth'(users);
    job_ctx[slot].noise_var = noise_var;
    job_ctx[slot^1].users = UserCntWidth'(Users);
    job_ctx[slot^1].noise_var = 32'($urandom);

    rows_seen = 0;
    terms_seen = 1'b0;
    stat_seen = 1'b0;
    expect_slot = slot;
    expect_group = group;
    w_free <= free_delay == 0;

    model.bpu(users, noise_var, hr, hi, wr, wi, inv_bias, sinr, sat, floors);
    model.bias_engine(users, wr, wi, hr, hi, model_inv_bias, model_sinr, model_bias_sat);
    spec_terms(users, wr, wi, hr, hi, spec_inv_bias, spec_sinr, spec_sat);
    spec_sat += sat - model_bias_sat;

    @(posedge clk);
    start = cycle;
    first_row_cycle = cycle;
    fork
      send_frame(hr, hi, use_hi, slot, group);
      begin
        if (free_delay > 0) begin
          repeat (free_delay) @(posedge clk);
          w_free <= 1'b1;
        end
      end
    join
    while (!terms_seen && cycle - start < TimeoutCycles) @(posedge clk);
    @(posedge clk);
    if (!terms_seen) begin
      $error("%s: no terms after %0d cycles", label, TimeoutCycles);
      errors++;
      return;
    end

    // bit-exact against the reference model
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
      if (got_terms[u].inv_bias != TermWidth'(spec_inv_bias[u])
          || got_terms[u].sinr != SinrWidth'(spec_sinr[u])) begin
        $error("%s: user %0d terms inv_bias %0d sinr %0d, bench %0d %0d", label, u,
               got_terms[u].inv_bias, got_terms[u].sinr, spec_inv_bias[u], spec_sinr[u]);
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
    if (got_stat.saturations != StatIncWidth'(spec_sat)) begin
      $error("%s: %0d saturations, bench %0d", label, got_stat.saturations, spec_sat);
      mismatches++;
    end
    checks++;
    if (terms_cycle - first_row_cycle > MaxCycles + free_delay) begin
      $error("%s: %0d cycles from the first H row to the terms, limit %0d", label,
             terms_cycle - first_row_cycle, MaxCycles);
      mismatches++;
    end

    // tolerance check of W against double precision, regular channels only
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

    $display("%s: users %0d N0 %0d, %0d cycles, %0d saturations, %0d floors, %0d mismatches",
             label, users, noise_var, terms_cycle - first_row_cycle, got_stat.saturations,
             got_stat.floors, mismatches);
    errors += mismatches;
  endtask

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

  initial begin
    plane_t hr;
    plane_t hi;
    int seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model = new(1'b0);
    lane = '0;
    job_ctx = '0;
    w_free = 1'b1;
    building = 1'b0;
    expect_slot = '0;
    expect_group = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // nominal channels
    random_channel(Users, NominalRms, hr, hi);
    run_case("eight users 20 dB", Users, noise_for(20.0), hr, hi, 1'b0, 0, 0, 1'b1);
    random_channel(1, NominalRms, hr, hi);
    run_case("one user 10 dB", 1, noise_for(10.0), hr, hi, 1'b1, 1, 0, 1'b1);
    for (int t = 0; t < 4; t++) begin
      automatic int users = 2 + int'($urandom_range(6));
      random_channel(users, NominalRms * (0.5 + real'($urandom_range(100)) / 100.0), hr, hi);
      run_case($sformatf("random %0d", t), users, noise_for(real'($urandom_range(30))), hr, hi,
               1'($urandom), slot_t'($urandom), 0, 1'b1);
    end

    // frames for other units and Y frames in between
    send_foreign();
    random_channel(Users, NominalRms, hr, hi);
    run_case("eight users 30 dB after foreign frames", Users, noise_for(30.0), hr, hi, 1'b1, 0, 0,
             1'b1);

    // W buffer not free at first
    random_channel(4, NominalRms, hr, hi);
    run_case("w_free late", 4, noise_for(15.0), hr, hi, 1'b0, 1, 500, 1'b1);

    // two users on identical columns without noise: the second pivot floors
    random_channel(2, NominalRms, hr, hi);
    for (int b = 0; b < Antennas; b++) begin
      hr[b][1] = hr[b][0];
      hi[b][1] = hi[b][0];
    end
    run_case("rank deficient", 2, 0, hr, hi, 1'b0, 0, 0, 1'b0);

    // full-scale entries, including the most negative value
    for (int b = 0; b < Antennas; b++) begin
      for (int u = 0; u < Users; u++) begin
        hr[b][u] = shortint'($urandom);
        hi[b][u] = (b + u) % 7 == 0 ? -16'sd32768 : shortint'($urandom);
      end
    end
    run_case("full scale", Users, 0, hr, hi, 1'b1, 1, 0, 1'b0);
    for (int b = 0; b < Antennas; b++) begin
      for (int u = 0; u < Users; u++) begin
        hr[b][u] = (u % 2) ? 16'sd32767 : -16'sd32768;
        hi[b][u] = -16'sd32768;
      end
    end
    run_case("full scale constant", Users, 32'hffff_ffff, hr, hi, 1'b0, 0, 0, 1'b0);

    // zero channel with zero noise: every pivot floors
    foreach (hr[b, u]) begin
      hr[b][u] = 0;
      hi[b][u] = 0;
    end
    run_case("zero channel", 3, 0, hr, hi, 1'b0, 1, 0, 1'b0);

    // a noise variance of 1024 puts the pivot exactly on the floor, which is not floored
    run_case("pivot on the floor", 1, 1024, hr, hi, 1'b0, 0, 0, 1'b0);

    repeat (8) @(posedge clk);
    if (errors == 0) $display("TEST PASSED: %0d checks", checks);
    else $fatal(1, "FAIL: %0d errors in %0d checks", errors, checks);
    $finish;
  end

  // frames aimed at the unit arrive only while it is idle
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !out.row_valid);

endmodule
