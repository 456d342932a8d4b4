module tb;
  import lup_pkg::*;
  import lup_model_pkg::*;

  // the FR2 build's unit with the soft-input option
  function automatic cfg_t soft_cfg(cfg_t cfg);
    cfg.has_soft_input = 1'b1;
    return cfg;
  endfunction

  localparam cfg_t Cfg = soft_cfg(CfgFr2);
  localparam int unsigned MaxCycles = 600;
  localparam int unsigned ScheduleCycles = 523;

  `include "bpu_bench.svh"

  longint unsigned first_row_cycle;

  // The bench's own reading of the number format specification, section Bias engine, used
  // beside the reference model's bias engine on the model's W rows. Which users are unresolved
  // is the model's.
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
      // a user that the model finds unresolved takes a zero SINR term
      if (model.last_unresolved[u]) sinr[u] = 0;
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

  task automatic wait_terms(input longint unsigned start);
    while (!terms_seen && cycle - start < TimeoutCycles) @(posedge clk);
    @(posedge clk);
  endtask

  // A matrix of columns columns, the users followed by the interference vectors. The bias terms
  // and their events are those of the users alone.
  task automatic run_irc_case(input string label, input int users, input int columns,
                              input int unsigned noise_var, input plane_t hr, input plane_t hi,
                              input bit use_hi, input slot_t slot, input int free_delay,
                              input bit regular);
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
    set_context(slot, users, columns, noise_var, Users);
    expect_matrix(slot, group);
    w_free <= free_delay == 0;

    model.bpu(users, columns, noise_var, hr, hi, wr, wi, inv_bias, sinr, sat, floors);
    model.bias_engine(users, wr, wi, hr, hi, model_inv_bias, model_sinr, model_bias_sat, 1'b0,
                      columns, model_floored());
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
    wait_terms(start);
    if (terms_missing(label)) return;

    // bit-exact against the reference model and the bench's own terms
    check_model(label, wr, wi, inv_bias, sinr, mismatches);
    for (int u = 0; u < Users; u++) begin
      if (got_terms[u].inv_bias != TermWidth'(spec_inv_bias[u])
          || got_terms[u].sinr != SinrWidth'(spec_sinr[u])) begin
        $error("%s: user %0d terms inv_bias %0d sinr %0d, bench %0d %0d", label, u,
               got_terms[u].inv_bias, got_terms[u].sinr, spec_inv_bias[u], spec_sinr[u]);
        mismatches++;
      end
    end
    check_stat(label, slot, sat, floors, mismatches);
    if (got_stat.saturations != StatIncWidth'(spec_sat)) begin
      $error("%s: %0d saturations, bench %0d", label, got_stat.saturations, spec_sat);
      mismatches++;
    end
    check_latency(label, first_row_cycle, MaxCycles, free_delay, mismatches);
    if (free_delay == 0) check_plain_schedule(label, first_row_cycle, mismatches);
    else check_late_schedule(label, mismatches);
    if (regular) check_lmmse(label, columns, noise_var, hr, hi, mismatches);

    $display(
        "%s: users %0d columns %0d N0 %0d, %0d cycles, %0d saturations, %0d floors, %0d mismatches",
        label, users, columns, noise_var, terms_cycle - first_row_cycle, got_stat.saturations,
        got_stat.floors, mismatches);
    errors += mismatches;
  endtask

  task automatic run_case(input string label, input int users, input int unsigned noise_var,
                          input plane_t hr, input plane_t hi, input bit use_hi, input slot_t slot,
                          input int free_delay, input bit regular);
    run_irc_case(label, users, users, noise_var, hr, hi, use_hi, slot, free_delay, regular);
  endtask

  // A soft-input matrix: W rows, terms with mu in the SINR field, the T block, n and the events
  // bit-exact against the reference model's soft-input basepoint unit.
  task automatic run_soft_case(input string label, input int users, input int columns,
                               input int unsigned noise_var, input int unsigned precision[Users],
                               input plane_t hr, input plane_t hi, input bit use_hi,
                               input slot_t slot);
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
    int mismatches = 0;
    longint unsigned start;
    group_t group = group_t'($urandom);

    for (int s = 0; s < Slots; s++) job_ctx[s] = '0;
    set_context(slot, users, columns, noise_var, Users);
    set_soft_context(slot, users, columns, noise_var, precision, loadings);
    expect_matrix(slot, group);
    w_free <= 1'b1;
    model.bpu_soft(users, columns, noise_var, loadings, 1'b1, hr, hi, wr, wi, inv_bias, mu, t_re,
                   t_im, n, sat, floors);

    @(posedge clk);
    start = cycle;
    first_row_cycle = cycle;
    send_frame(hr, hi, use_hi, slot, group);
    wait_terms(start);
    if (terms_missing(label)) return;

    check_model(label, wr, wi, inv_bias, mu, mismatches);
    check_soft_terms(label, t_re, t_im, n, mismatches);
    check_stat(label, slot, sat, floors, mismatches);
    check_latency(label, first_row_cycle, MaxCycles, 0, mismatches);
    check_soft_schedule(label, first_row_cycle, columns, mismatches);

    $display("%s: soft input, users %0d columns %0d N0 %0d, %0d cycles, %0d saturations, %s",
             label, users, columns, noise_var, terms_cycle - first_row_cycle, got_stat.saturations,
             $sformatf("%0d floors, %0d mismatches", got_stat.floors, mismatches));
    errors += mismatches;
  endtask

  // soft-input matrices, with plain ones in between
  task automatic soft_cases();
    plane_t hr;
    plane_t hi;
    int unsigned precision[Users];

    random_channel(Users, NominalRms, hr, hi);
    random_precision(Users, precision);
    run_soft_case("soft, eight users 20 dB", Users, Users, noise_for(20.0), precision, hr, hi, 1'b0,
                  0);
    run_case("plain after soft", Users, noise_for(20.0), hr, hi, 1'b1, 1, 0, 1'b1);
    foreach (precision[u]) precision[u] = u < Users ? 256 : 0;
    run_soft_case("soft, precisions 1.0", Users, Users, noise_for(20.0), precision, hr, hi, 1'b1,
                  1);
    foreach (precision[u]) precision[u] = u < Users ? 65535 : 0;
    run_soft_case("soft, precisions 255.996", Users, Users, noise_for(20.0), precision, hr, hi,
                  1'b0, 0);
    for (int u = 0; u < Users; u++) precision[u] = u % 2 ? 65535 : 256;
    run_soft_case("soft, precisions 1.0 and 255.996", Users, Users, noise_for(30.0), precision, hr,
                  hi, 1'b1, 1);

    random_channel(1, NominalRms, hr, hi);
    random_precision(1, precision);
    run_soft_case("soft, one user", 1, 1, noise_for(10.0), precision, hr, hi, 1'b0, 0);
    run_case("plain one user after soft", 1, noise_for(10.0), hr, hi, 1'b0, 1, 0, 1'b1);

    random_channel(Users, NominalRms, hr, hi);
    random_precision(6, precision);
    run_soft_case("soft, six users, two interferers", 6, Users, noise_for(20.0), precision, hr, hi,
                  1'b1, 1);
    random_precision(1, precision);
    run_soft_case("soft, one user, seven interferers", 1, Users, noise_for(25.0), precision, hr, hi,
                  1'b0, 0);
    random_channel(5, NominalRms, hr, hi);
    random_precision(3, precision);
    run_soft_case("soft, three users, two interferers", 3, 5, noise_for(15.0), precision, hr, hi,
                  1'b1, 0);
    run_irc_case("plain three users, two interferers", 3, 5, noise_for(15.0), hr, hi, 1'b0, 1, 0,
                 1'b1);

    // two users on one beam without noise, with priors on both: a pivot floors
    random_channel(2, NominalRms, hr, hi);
    same_beam(hr, hi, 1, 0);
    random_precision(2, precision);
    run_soft_case("soft, rank deficient", 2, 2, 0, precision, hr, hi, 1'b0, 1);
    random_channel(Users, NominalRms, hr, hi);
    same_beam(hr, hi, 5, 2);
    random_precision(Users, precision);
    run_soft_case("soft, rank deficient among eight", Users, Users, 0, precision, hr, hi, 1'b1, 0);
    run_case("plain rank deficient among eight", Users, 0, hr, hi, 1'b0, 1, 0, 1'b0);

    // full scale, every kind of saturation
    full_scale_channel(hr, hi);
    random_precision(Users, precision);
    run_soft_case("soft, full scale", Users, Users, noise_for(0.0), precision, hr, hi, 1'b1, 1);
    zero_channel(hr, hi);
    random_precision(3, precision);
    run_soft_case("soft, zero channel", 3, 4, 0, precision, hr, hi, 1'b0, 0);

    // a pair on one beam at precisions 1.0, without noise and with a little: the second pivot
    // floors, and its user's n must be the largest term
    random_channel(2, NominalRms, hr, hi);
    same_beam(hr, hi, 1, 0);
    foreach (precision[u]) precision[u] = u < 2 ? 256 : 0;
    run_soft_case("soft, pair on one beam, N0 0", 2, 2, 0, precision, hr, hi, 1'b1, 1);
    check_floored("soft, pair on one beam, N0 0");
    run_soft_case("soft, pair on one beam, N0 256", 2, 2, 256, precision, hr, hi, 1'b0, 0);
    check_floored("soft, pair on one beam, N0 256");
  endtask

  // Unresolved users (number format specification, Bias engine, Unresolved users), with the
  // model's terms: an identical pair without noise, with a little and with N0 = 1016, where the
  // second pivot is near the floor, a pair whose steering vectors differ slightly, and an
  // interference vector on a user's channel, each without and with soft input.
  task automatic unresolved_cases();
    plane_t hr;
    plane_t hi;
    int unsigned precision[Users];
    int unsigned pair_noise[3] = '{0, 256, 1016};
    real pair_delta[3] = '{0.0005, 0.001, 0.002};
    int draws;
    string label;

    random_channel(2, NominalRms, hr, hi);
    same_beam(hr, hi, 1, 0);
    foreach (precision[u]) precision[u] = u < 2 ? 256 : 0;
    foreach (pair_noise[k]) begin
      // the second pivot floors without noise and with N0 = 256, so its user is unresolved
      label = $sformatf("identical pair, N0 %0d", pair_noise[k]);
      run_case(label, 2, pair_noise[k], hr, hi, 1'(k), slot_t'(k), 0, 1'b0);
      check_unresolved(label, 2, 1'b0, k < 2);
      label = $sformatf("soft, identical pair, N0 %0d", pair_noise[k]);
      run_soft_case(label, 2, 2, pair_noise[k], precision, hr, hi, 1'(k + 1), slot_t'(k + 1));
      check_unresolved(label, 2, 1'b1, k < 2);
    end

    foreach (pair_delta[k]) begin
      zero_channel(hr, hi);
      steering_pair(0.7, pair_delta[k], hr, hi);
      label = $sformatf("steering pair %0.4f apart, N0 0", pair_delta[k]);
      run_case(label, 2, 0, hr, hi, 1'b0, 0, 0, 1'b0);
      check_unresolved(label, 2, 1'b0, 1'b0);
      label = $sformatf("steering pair %0.4f apart, 30 dB", pair_delta[k]);
      run_case(label, 2, noise_for(30.0), hr, hi, 1'b1, 1, 0, 1'b0);
      check_unresolved(label, 2, 1'b0, 1'b0);
      label = $sformatf("soft, steering pair %0.4f apart, N0 0", pair_delta[k]);
      run_soft_case(label, 2, 2, 0, precision, hr, hi, 1'b0, 0);
      check_unresolved(label, 2, 1'b1, 1'b0);
      label = $sformatf("soft, steering pair %0.4f apart, 30 dB", pair_delta[k]);
      run_soft_case(label, 2, 2, noise_for(30.0), precision, hr, hi, 1'b1, 1);
      check_unresolved(label, 2, 1'b1, 1'b0);
    end

    // the interference vector's pivot floors, and its unit column's T entries enter d
    random_channel(5, NominalRms, hr, hi);
    same_beam(hr, hi, 4, 1);
    random_precision(4, precision);
    label = "soft, interferer on a user's channel";
    run_soft_case(label, 4, 5, 0, precision, hr, hi, 1'b0, 0);
    check_unresolved(label, 4, 1'b1, 1'b0);
    label = "interferer on a user's channel, again";
    run_irc_case(label, 4, 5, 0, hr, hi, 1'b1, 1, 0, 1'b0);
    check_unresolved(label, 4, 1'b0, 1'b0);

    // a resolved user with a negative bias before the clamp keeps its formula noise term
    draws = negative_bias_channel(hr, hi, precision);
    label = "soft, negative bias";
    if (draws != 0) begin
      run_soft_case(label, 1, 2, NegativeBiasNoise, precision, hr, hi, 1'b1, 1);
      check_unresolved(label, 1, 1'b1, 1'b0);
    end
    check_negative_bias(label, draws);
  endtask

  initial begin
    plane_t hr;
    plane_t hi;
    int seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model = new(1'b0);
    lane = '0;
    mx = '0;
    reset_unit();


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
    same_beam(hr, hi, 1, 0);
    run_case("rank deficient", 2, 0, hr, hi, 1'b0, 0, 0, 1'b0);

    // full-scale entries, including the most negative value
    full_scale_channel(hr, hi);
    run_case("full scale", Users, 0, hr, hi, 1'b1, 1, 0, 1'b0);
    constant_channel(hr, hi);
    run_case("full scale constant", Users, 32'hffff_ffff, hr, hi, 1'b0, 0, 0, 1'b0);

    // zero channel with zero noise: every pivot floors
    zero_channel(hr, hi);
    run_case("zero channel", 3, 0, hr, hi, 1'b0, 1, 0, 1'b0);

    // a noise variance of 1024 puts the pivot exactly on the floor, which is not floored
    run_case("pivot on the floor", 1, 1024, hr, hi, 1'b0, 0, 0, 1'b0);

    // interference vectors up to the build's columns, and fewer than that
    random_channel(Users, NominalRms, hr, hi);
    run_irc_case("six users, two interferers", 6, 8, noise_for(20.0), hr, hi, 1'b0, 1, 0, 1'b1);
    random_channel(Users, NominalRms, hr, hi);
    run_irc_case("one user, seven interferers", 1, 8, noise_for(25.0), hr, hi, 1'b1, 0, 0, 1'b1);
    random_channel(5, NominalRms, hr, hi);
    run_irc_case("three users, two interferers", 3, 5, noise_for(15.0), hr, hi, 1'b0, 0, 0, 1'b1);

    // an interference vector equal to a user's channel without noise: its pivot floors
    random_channel(5, NominalRms, hr, hi);
    same_beam(hr, hi, 4, 1);
    run_irc_case("interferer on a user's channel", 4, 5, 0, hr, hi, 1'b1, 1, 0, 1'b0);

    // an all-zero interference vector, with noise and without
    random_channel(7, NominalRms, hr, hi);
    zero_column(hr, hi, 6);
    run_irc_case("zero interference vector", 5, 7, noise_for(20.0), hr, hi, 1'b0, 0, 0, 1'b1);
    run_irc_case("zero interference vector without noise", 5, 7, 0, hr, hi, 1'b1, 1, 0, 1'b0);

    // an interferer 10 dB above the users, whose diagonal saturates at the load
    random_channel(Users, NominalRms, hr, hi);
    scale_column(hr, hi, 7, $sqrt(10.0));
    run_irc_case("strong interferer", 7, 8, noise_for(30.0), hr, hi, 1'b0, 1, 0, 1'b0);

    soft_cases();
    unresolved_cases();
    finish_bench();
  end

endmodule
