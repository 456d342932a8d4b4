module tb;
  import lup_pkg::*;
  import lup_model_pkg::*;

  // the 16-layer build's unit with the soft-input option
  function automatic cfg_t soft_cfg(cfg_t cfg);
    cfg.has_soft_input = 1'b1;
    return cfg;
  endfunction

  localparam cfg_t Cfg = soft_cfg(CfgL16);
  localparam int unsigned SoftPeriodBudget = 930;
  localparam int unsigned PeriodBudget = 900;
  localparam int unsigned TermsBudget = 880;
  localparam int unsigned ScheduleCycles = 852;

  `include "bpu_bench.svh"

  longint unsigned sof_cycle;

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

  // The terms are taken at the edge, and the monitor has stored them by the falling edge.
  task automatic wait_terms();
    longint unsigned start = cycle;
    forever begin
      @(posedge clk);
      if (out.terms_valid || cycle - start >= TimeoutCycles) break;
    end
    @(negedge clk);
  endtask

  // One matrix: the frame goes out at once, the outputs are checked as soon as the terms are
  // out, and the task returns in the cycle after done, so the next call follows back to back.
  // With foreign set, a frame for another unit passes on the port while the unit builds.
  // The matrix has columns columns, the users followed by the interference vectors, and the bias
  // terms and their events are those of the users alone.
  task automatic run_irc_case(input string label, input int users, input int columns,
                              input int unsigned noise_var, input plane_t hr, input plane_t hi,
                              input slot_t slot, input int free_delay, input bit regular,
                              input bit foreign, output longint unsigned first_row);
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
    group_t group = group_t'($urandom);

    job_ctx[slot] = '0;
    set_context(slot, users, columns, noise_var, $urandom_range(Users));

    model.bpu(users, columns, noise_var, hr, hi, wr, wi, inv_bias, sinr, sat, floors);
    model.bias_engine(users, wr, wi, hr, hi, model_inv_bias, model_sinr, model_bias_sat, 1'b0,
                      columns, model_floored());

    expect_matrix(slot, group);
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
    wait_terms();
    wait fork;
    first_row = sof_cycle;
    if (terms_missing(label)) return;

    // every W row and term bit-exact against the reference model
    check_model(label, wr, wi, inv_bias, sinr, mismatches);
    for (int u = 0; u < Users; u++) begin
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
    check_stat(label, slot, sat, floors, mismatches);
    check_latency(label, sof_cycle, TermsBudget, free_delay, mismatches);
    if (free_delay == 0) check_plain_schedule(label, sof_cycle, mismatches);
    else check_late_schedule(label, mismatches);
    if (regular) check_lmmse(label, columns, noise_var, hr, hi, mismatches);

    $display("%s: users %0d columns %0d N0 %0d, %0d cycles to the terms, %s", label, users,
             columns, noise_var, terms_cycle - sof_cycle,
             $sformatf("%0d saturations, %0d floors, %0d mismatches", got_stat.saturations,
                       got_stat.floors, mismatches));
    errors += mismatches;
  endtask

  task automatic run_case(input string label, input int users, input int unsigned noise_var,
                          input plane_t hr, input plane_t hi, input slot_t slot,
                          input int free_delay, input bit regular, input bit foreign,
                          output longint unsigned first_row);
    run_irc_case(label, users, users, noise_var, hr, hi, slot, free_delay, regular, foreign,
                 first_row);
  endtask

  // A soft-input matrix sent at once, back to back with the one before, and checked
  // bit-exact against the reference model's soft-input basepoint unit.
  task automatic run_soft_case(input string label, input int users, input int columns,
                               input int unsigned noise_var, input int unsigned precision[Users],
                               input plane_t hr, input plane_t hi, input slot_t slot,
                               output longint unsigned first_row);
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
    group_t group = group_t'($urandom);

    job_ctx[slot] = '0;
    set_context(slot, users, columns, noise_var, $urandom_range(Users));
    set_soft_context(slot, users, columns, noise_var, precision, loadings);
    model.bpu_soft(users, columns, noise_var, loadings, 1'b1, hr, hi, wr, wi, inv_bias, mu, t_re,
                   t_im, n, sat, floors);
    expect_matrix(slot, group);
    w_free <= 1'b1;

    fork
      send_frame(hr, hi, UnitIndex, slot, group);
    join_none
    wait_terms();
    wait fork;
    first_row = sof_cycle;
    if (terms_missing(label)) return;

    check_model(label, wr, wi, inv_bias, mu, mismatches);
    check_soft_terms(label, t_re, t_im, n, mismatches);
    check_stat(label, slot, sat, floors, mismatches);
    check_soft_schedule(label, sof_cycle, columns, mismatches);
    $display("%s: soft input, users %0d columns %0d N0 %0d, %0d cycles to the terms, %s", label,
             users, columns, noise_var, terms_cycle - sof_cycle,
             $sformatf("%0d saturations, %0d floors, %0d mismatches", got_stat.saturations,
                       got_stat.floors, mismatches));
    errors += mismatches;
  endtask

  // soft-input matrices back to back, with plain ones in between
  task automatic soft_cases();
    plane_t hr;
    plane_t hi;
    int unsigned precision[Users];
    longint unsigned first_row;
    longint unsigned previous_row;
    longint unsigned period_figure;

    random_channel(Users, NominalRms, hr, hi);
    random_precision(Users, precision);
    run_soft_case("soft, sixteen users 20 dB", Users, Users, noise_for(20.0), precision, hr, hi, 0,
                  first_row);
    previous_row = first_row;
    foreach (precision[u]) precision[u] = 65535;
    run_soft_case("soft, precisions 255.996 back to back", Users, Users, noise_for(20.0), precision,
                  hr, hi, 1, first_row);
    period_figure = first_row - previous_row;
    previous_row  = first_row;
    foreach (precision[u]) precision[u] = 256;
    run_soft_case("soft, precisions 1.0 back to back", Users, Users, noise_for(30.0), precision, hr,
                  hi, 0, first_row);
    if (first_row - previous_row > period_figure) period_figure = first_row - previous_row;
    $display(
        "soft input: cycles from the first H row to the next frame's first row: %0d (budget %0d)",
        period_figure, SoftPeriodBudget);
    checks++;
    if (period_figure > SoftPeriodBudget) begin
      $error("soft-input unit period %0d cycles, budget %0d", period_figure, SoftPeriodBudget);
      errors++;
    end
    run_case("plain after soft", Users, noise_for(20.0), hr, hi, 1, 0, 1'b1, 1'b0, first_row);

    random_channel(1, NominalRms, hr, hi);
    random_precision(1, precision);
    run_soft_case("soft, one user", 1, 1, noise_for(10.0), precision, hr, hi, 1, first_row);
    random_channel(Users, NominalRms, hr, hi);
    random_precision(12, precision);
    run_soft_case("soft, twelve users, four interferers", 12, Users, noise_for(20.0), precision, hr,
                  hi, 0, first_row);
    random_precision(1, precision);
    run_soft_case("soft, one user, fifteen interferers", 1, Users, noise_for(25.0), precision, hr,
                  hi, 1, first_row);
    run_irc_case("plain one user, fifteen interferers", 1, Users, noise_for(25.0), hr, hi, 0, 0,
                 1'b0, 1'b0, first_row);

    random_channel(Users, NominalRms, hr, hi);
    same_beam(hr, hi, 11, 4);
    random_precision(Users, precision);
    run_soft_case("soft, rank deficient among sixteen", Users, Users, 0, precision, hr, hi, 1,
                  first_row);
    full_scale_channel(hr, hi);
    run_soft_case("soft, full scale", Users, Users, noise_for(0.0), precision, hr, hi, 0,
                  first_row);

    // a pair on one beam at precisions 1.0, without noise and with a little: the second pivot
    // floors, and its user's n must be the largest term
    random_channel(2, NominalRms, hr, hi);
    same_beam(hr, hi, 1, 0);
    foreach (precision[u]) precision[u] = u < 2 ? 256 : 0;
    run_soft_case("soft, pair on one beam, N0 0", 2, 2, 0, precision, hr, hi, 1, first_row);
    check_floored("soft, pair on one beam, N0 0");
    run_soft_case("soft, pair on one beam, N0 256", 2, 2, 256, precision, hr, hi, 0, first_row);
    check_floored("soft, pair on one beam, N0 256");
  endtask

  // Unresolved users (number format specification, Bias engine, Unresolved users), with the
  // model's terms: an identical pair without noise, with a little and with N0 = 1016, where the
  // second pivot is near the floor, a pair whose steering vectors differ slightly, alone and
  // among twelve users and four interferers, and an interference vector on a user's channel, each
  // without and with soft input, back to back.
  task automatic unresolved_cases();
    plane_t hr;
    plane_t hi;
    int unsigned precision[Users];
    int unsigned pair_noise[3] = '{0, 256, 1016};
    real pair_delta[3] = '{0.0005, 0.001, 0.002};
    longint unsigned first_row;
    int draws;
    string label;

    random_channel(2, NominalRms, hr, hi);
    same_beam(hr, hi, 1, 0);
    foreach (precision[u]) precision[u] = u < 2 ? 256 : 0;
    foreach (pair_noise[k]) begin
      // the second pivot floors without noise and with N0 = 256, so its user is unresolved
      label = $sformatf("identical pair, N0 %0d", pair_noise[k]);
      run_case(label, 2, pair_noise[k], hr, hi, 0, 0, 1'b0, 1'b0, first_row);
      check_unresolved(label, 2, 1'b0, k < 2);
      label = $sformatf("soft, identical pair, N0 %0d", pair_noise[k]);
      run_soft_case(label, 2, 2, pair_noise[k], precision, hr, hi, 1, first_row);
      check_unresolved(label, 2, 1'b1, k < 2);
    end

    foreach (pair_delta[k]) begin
      zero_channel(hr, hi);
      steering_pair(0.7, pair_delta[k], hr, hi);
      label = $sformatf("steering pair %0.4f apart, N0 0", pair_delta[k]);
      run_case(label, 2, 0, hr, hi, 0, 0, 1'b0, 1'b0, first_row);
      check_unresolved(label, 2, 1'b0, 1'b0);
      label = $sformatf("soft, steering pair %0.4f apart, 30 dB", pair_delta[k]);
      run_soft_case(label, 2, 2, noise_for(30.0), precision, hr, hi, 1, first_row);
      check_unresolved(label, 2, 1'b1, 1'b0);
    end

    // the pair 0.001 apart as users 0 and 1 of twelve, with four interference vectors
    random_channel(Users, NominalRms, hr, hi);
    steering_pair(0.7, 0.001, hr, hi);
    random_precision(12, precision);
    label = "steering pair among twelve users, four interferers, 30 dB";
    run_irc_case(label, 12, Users, noise_for(30.0), hr, hi, 0, 0, 1'b0, 1'b0, first_row);
    check_unresolved(label, 12, 1'b0, 1'b0);
    label = "soft, steering pair among twelve users, four interferers, 30 dB";
    run_soft_case(label, 12, Users, noise_for(30.0), precision, hr, hi, 1, first_row);
    check_unresolved(label, 12, 1'b1, 1'b0);

    // the interference vector's pivot floors, and its unit column's T entries enter d
    random_channel(12, NominalRms, hr, hi);
    same_beam(hr, hi, 11, 3);
    random_precision(10, precision);
    label = "soft, interferer on a user's channel";
    run_soft_case(label, 10, 12, 0, precision, hr, hi, 0, first_row);
    check_unresolved(label, 10, 1'b1, 1'b0);

    // a resolved user with a negative bias before the clamp keeps its formula noise term
    draws = negative_bias_channel(hr, hi, precision);
    label = "soft, negative bias";
    if (draws != 0) begin
      run_soft_case(label, 1, 2, NegativeBiasNoise, precision, hr, hi, 1, first_row);
      check_unresolved(label, 1, 1'b1, 1'b0);
    end
    check_negative_bias(label, draws);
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
    reset_unit();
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
    same_beam(hr, hi, 11, 4);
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
    same_beam(hr, hi, 8, 0);
    run_case("rank deficient among nine", 9, 0, hr, hi, 0, 0, 1'b0, 1'b0, first_row);

    // full-scale entries, including the most negative value
    full_scale_channel(hr, hi);
    run_case("full scale", Users, 0, hr, hi, 1, 0, 1'b0, 1'b0, first_row);

    // every entry saturates at the load, more events in one cycle than 8 bits hold
    constant_channel(hr, hi);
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
    constant_channel(hr, hi);
    for (int b = 0; b < Antennas; b++) begin
      for (int u = 9; u < Users; u++) begin
        hr[b][u] = 0;
        hi[b][u] = 0;
      end
    end
    run_case("full scale constant, nine users", 9, 32'hffff_ffff, hr, hi, 1, 0, 1'b0, 1'b0,
             first_row);

    // zero channel with zero noise: every pivot of an active user floors
    zero_channel(hr, hi);
    run_case("zero channel", 13, 0, hr, hi, 0, 0, 1'b0, 1'b0, first_row);

    // a noise variance of 1024 puts the pivot exactly on the floor, which is not floored
    run_case("pivot on the floor", Users, 1024, hr, hi, 1, 0, 1'b0, 1'b0, first_row);

    // interference vectors up to the build's columns, and fewer than that, back to back
    random_channel(Users, NominalRms, hr, hi);
    run_irc_case("twelve users, four interferers", 12, 16, noise_for(20.0), hr, hi, 0, 0, 1'b1,
                 1'b1, first_row);
    random_channel(Users, NominalRms, hr, hi);
    run_irc_case("three users, thirteen interferers", 3, 16, noise_for(25.0), hr, hi, 1, 0, 1'b1,
                 1'b0, first_row);
    random_channel(12, NominalRms, hr, hi);
    run_irc_case("nine users, three interferers", 9, 12, noise_for(15.0), hr, hi, 0, 0, 1'b1, 1'b0,
                 first_row);

    // an interference vector equal to a user's channel without noise: its pivot floors
    random_channel(12, NominalRms, hr, hi);
    same_beam(hr, hi, 11, 3);
    run_irc_case("interferer on a user's channel", 10, 12, 0, hr, hi, 1, 0, 1'b0, 1'b0, first_row);

    // an all-zero interference vector, with noise and without
    random_channel(Users, NominalRms, hr, hi);
    zero_column(hr, hi, 13);
    run_irc_case("zero interference vector", 12, 16, noise_for(20.0), hr, hi, 0, 0, 1'b1, 1'b0,
                 first_row);
    run_irc_case("zero interference vector without noise", 12, 16, 0, hr, hi, 1, 0, 1'b0, 1'b0,
                 first_row);

    // an interferer 10 dB above the users, whose diagonal saturates at the load
    random_channel(Users, NominalRms, hr, hi);
    scale_column(hr, hi, 15, $sqrt(10.0));
    run_irc_case("strong interferer", 12, 16, noise_for(30.0), hr, hi, 0, 0, 1'b0, 1'b0, first_row);

    soft_cases();
    unresolved_cases();

    finish_bench();
  end

endmodule
