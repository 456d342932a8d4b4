  // channel sets

  localparam int unsigned BuildCsets = 4;
  localparam real CsDopplerShare = 0.05;
  localparam int unsigned EverySymbol = 16'h1ffe;

  // unit period of the budgets, and the budgets' start and tail
  localparam longint unsigned UnitPeriod = Users > 8 ? 900 : Fr1Build ? 540 : 610;
  localparam longint unsigned CsStartBudget = Users > 8 ? 2000 : 1500;
  localparam longint unsigned CsTailBudget = 800;
  localparam longint unsigned HWaitCycles = 64;
  localparam longint unsigned SegmentSlack = 32;

  // every AW of the LLR writes while a budget test runs
  bit cs_aw_log;
  longint unsigned cs_aw_cycle[$];
  longint unsigned cs_aw_lo[$];
  longint unsigned cs_aw_hi[$];

  always @(negedge clk) begin : cs_write_monitor
    if (cs_aw_log && rst_n && wr_req.aw_valid && wr_rsp.aw_ready) begin
      cs_aw_cycle.push_back(cycle);
      cs_aw_lo.push_back(longint'(wr_req.aw.addr));
      cs_aw_hi.push_back(longint'(wr_req.aw.addr) +
                         (longint'(wr_req.aw.len) + 1) * longint'(WrDataWidth / 8));
    end
  end

  function automatic lup_job_desc make_cs_job(int users, int symbols, int stride, int nsc,
                                              int mode, input int qm[MaxUsers],
                                              int unsigned starts);
    lup_job_desc desc = make_job(users, symbols, stride, nsc, mode, qm);
    desc.set_starts = starts;
    return desc;
  endfunction

  // a moving channel with the numerology of the build
  function automatic lup_plant cs_plant(lup_job_desc desc, int salt,
                                        real doppler_share = CsDopplerShare);
    lup_plant plant = draw(desc, salt);
    if (Fr1Build) begin
      plant.spacing_hz = 30.0e3;
      plant.delay_spread_s = 100.0e-9;
    end
    plant.doppler_hz = doppler_share * plant.spacing_hz;
    return plant;
  endfunction

  task automatic cs_submit_drawn(input lup_job_desc desc, input int salt, output lup_sb_job job);
    lup_plant plant = cs_plant(desc, salt);
    plant.build(desc, mem_cfg.mem);
    submit(desc, plant, job);
  endtask

  task automatic check_cs_build();
    logic [31:0] value;
    u_apb.read_ok(RegBuild, value);
    expect_true(value[BuildCsets], $sformatf("BUILD 0x%08x does not take channel sets", value));
  endtask

  // First cycle of an LLR write that holds the middle byte of user 0's chunk of symbol s in
  // group g. The chunk's ends can share a beat with the chunks beside it.
  function automatic longint unsigned chunk_write_cycle(lup_job_desc desc, int g, int s);
    longint unsigned middle = desc.llr_addr(0, s, int'(lup_dv_pkg::Lanes) * g, 0) +
        longint'(desc.group_lanes(g) * desc.qm[0] / 2);
    foreach (cs_aw_lo[i]) if (cs_aw_lo[i] <= middle && cs_aw_hi[i] > middle) return cs_aw_cycle[i];
    return 0;
  endfunction

  // Two sets from symbol 7 at stride 15, the channel held over the slot so that the hard
  // decisions are checked too. FR2 in either mode (+mode=1), FR1 and the 16-layer build with
  // 3,276 subcarriers.
  task automatic test_cs_carrier();
    int qm[MaxUsers] = '{8, 8, 8, 8, 8, 8, 8, 8};
    int mode = 0;
    int stride = 15;
    int nsc = Fr1Build ? 3276 : 792;
    longint unsigned limit = Fr1Build ? Fr1CarrierLimit : CarrierLimit;
    lup_job_desc desc;
    lup_plant plant;
    longint unsigned elapsed;
    void'($value$plusargs("mode=%d", mode));
    void'($value$plusargs("stride=%d", stride));

    desc = make_cs_job(int'(Users), 13, stride, nsc, mode, qm, 1 << 7);
    plant = cs_plant(desc, 2100, 0.0);
    plant.build(desc, mem_cfg.mem);
    mem_cfg.read_latency = 200;
    mem_cfg.drop_period = 8;
    check_cs_build();

    // the stride-5 carrier has no target and only reports its cycles
    if (stride == 5) begin
      lup_sb_job job;
      engine_init(0);
      submit(desc, plant, job);
      run_jobs(1, job, 0);
      $display("%s: %0d cycles from doorbell to completion interrupt at stride 5, no target",
               test_name, first_irq_cycle - doorbell_cycle);
    end else begin
      run_carrier(desc, plant, limit, elapsed);
    end
    expect_true(desc.sets() == 2, $sformatf("the carrier has %0d sets", desc.sets()));
  endtask

  // Thirteen sets on smaller jobs, at stride 15 (3 groups) and at stride 5 (2 groups and a
  // last group of 4 lanes with one H frame). The time from the doorbell to the completion
  // interrupt must stay within the start, every group-segment's budget and the tail, and the
  // mean spacing of the first LLR writes of the full groups' group-segments within the budget
  // of one.
  // +starts=N gives the jobs other set starts.
  task automatic test_cs_segment_budget();
    int qm[MaxUsers] = '{8, 8, 8, 8, 8, 8, 8, 8};
    int strides[2] = '{15, 5};
    int widths[2] = '{48, 36};
    int unsigned starts = EverySymbol;
    lup_sb_job job;

    void'($value$plusargs("starts=%d", starts));
    mem_cfg.read_latency = 200;
    mem_cfg.drop_period = 8;
    engine_init(0);
    check_cs_build();
    foreach (strides[i]) begin
      lup_job_desc desc = make_cs_job(int'(Users), 13, strides[i], widths[i], 0, qm, starts);
      lup_plant plant = cs_plant(desc, 2200 + i);
      int segments = desc.groups() * desc.sets();
      longint unsigned times[$];
      longint unsigned lane;
      longint unsigned budget;
      longint unsigned limit;
      longint unsigned elapsed;
      real spacing;
      real allowed;

      // Stride 5: one group-segment, stride 15: two consecutive ones. The lane time is that of
      // the longest group-segment, its H frames and Y frames.
      lane = 0;
      for (int g = 0; g < desc.groups(); g++) begin
        for (int d = 0; d < desc.sets(); d++) begin
          longint unsigned h_frames = Users > 8 ? 0 : (desc.group_basepoints(g) + 1) / 2;
          longint unsigned segment_lane = (h_frames + longint'(desc.set_symbols(d))) * FrameCycles;
          if (segment_lane > lane) lane = segment_lane;
        end
      end
      if (strides[i] == 15) lane *= 2;
      budget = (lane > UnitPeriod + HWaitCycles ? lane : UnitPeriod + HWaitCycles) + SegmentSlack;
      limit = CsStartBudget + CsTailBudget;
      if (strides[i] == 5) limit += longint'(segments) * budget;
      else limit += longint'((segments + 1) / 2) * budget;
      allowed = strides[i] == 5 ? real'(budget) : real'(budget) / 2.0;

      plant.build(desc, mem_cfg.mem);
      cs_aw_cycle.delete();
      cs_aw_lo.delete();
      cs_aw_hi.delete();
      cs_aw_log = 1'b1;
      submit(desc, plant, job);
      doorbell();
      drain(1);
      cs_aw_log = 1'b0;
      elapsed = first_irq_cycle - doorbell_cycle;

      // The writes of a partial last group can share bursts with the group before it, so the
      // spacing is taken over the full groups.
      for (int g = 0; g < desc.groups(); g++)
      for (int d = 0; d < desc.sets(); d++)
      if (desc.group_lanes(g) == int'(lup_dv_pkg::Lanes))
        times.push_back(chunk_write_cycle(desc, g, desc.set_first_symbol(d)));
      foreach (times[n])
        expect_true(times[n] != 0, $sformatf(
                    "stride %0d: no LLR write of group-segment %0d was seen", strides[i], n));
      expect_true(times.size() >= 3, $sformatf(
                  "stride %0d: %0d group-segments in full groups, too few to measure", strides[i],
                  times.size()));
      if (times.size() < 3) continue;
      spacing = real'(times[times.size()-1] - times[1]) / real'(times.size() - 2);
      $display("%s: stride %0d, %0d groups of %0d sets, %0d cycles, limit %0d", test_name,
               strides[i], desc.groups(), desc.sets(), elapsed, limit);
      $display("%s: stride %0d, %.1f cycles per group-segment, limit %.1f", test_name,
               strides[i], spacing, allowed);
      expect_true(elapsed <= limit, $sformatf(
                  "stride %0d: %0d cycles, limit %0d", strides[i], elapsed, limit));
      expect_true(spacing <= allowed, $sformatf(
                  "stride %0d: %.1f cycles per group-segment, limit %.1f", strides[i], spacing,
                  allowed));
    end
    check_idle(job, 1);
  endtask

  // the starts field checks, each against the model's own check of the bytes in the ring
  task automatic test_cs_desc_checks();
    int qm[MaxUsers] = '{2, 4, 0, 0, 0, 0, 0, 0};
    int unsigned reserved[4] = '{16'h0001, 16'h2000, 16'h4000, 16'h8000};
    lup_sb_job jobs[$];
    lup_sb_job job;
    lup_job_desc desc;
    lup_job_desc bad[$];
    longint unsigned one_set;

    engine_init(0);
    check_cs_build();

    // reserved bits of the field, also beside a start at S
    foreach (reserved[i]) begin
      desc = make_cs_job(2, 4, 5, 24, 0, qm, reserved[i] | (1 << 2));
      submit(desc, null, job, JobDescError, int'(DescReserved));
      jobs.push_back(job);
      bad.push_back(desc);
    end
    desc = make_cs_job(2, 4, 5, 24, 0, qm, 16'h8000 | (1 << 4));
    submit(desc, null, job, JobDescError, int'(DescReserved));
    jobs.push_back(job);
    bad.push_back(desc);

    // starts at and above S, S = 1 among them
    desc = make_cs_job(2, 4, 5, 24, 0, qm, (1 << 2) | (1 << 4));
    submit(desc, null, job, JobDescError, int'(DescSetStarts));
    jobs.push_back(job);
    bad.push_back(desc);
    desc = make_cs_job(2, 2, 15, 24, 0, qm, 1 << 12);
    submit(desc, null, job, JobDescError, int'(DescSetStarts));
    jobs.push_back(job);
    bad.push_back(desc);
    desc = make_cs_job(2, 1, 5, 24, 0, qm, 1 << 1);
    submit(desc, null, job, JobDescError, int'(DescSetStarts));
    jobs.push_back(job);
    bad.push_back(desc);

    // An h_base whose region holds one set and not two. A start at S adds no set, so the region
    // passes and the start fails; a start below S makes two sets, and the region fails.
    desc = make_cs_job(2, 4, 5, 24, 0, qm, 1 << 4);
    one_set = longint'(desc.basepoints() * desc.columns()) * VectorBytes;
    desc.h_base = (64'h1 << AddrWidth) - one_set;
    submit(desc, null, job, JobDescError, int'(DescSetStarts));
    jobs.push_back(job);
    bad.push_back(desc);
    desc = make_cs_job(2, 4, 5, 24, 0, qm, 1 << 2);
    desc.h_base = (64'h1 << AddrWidth) - one_set;
    submit(desc, null, job, JobDescError, int'(DescHBase));
    jobs.push_back(job);
    bad.push_back(desc);

    // the prior base after the field, which a job without soft input leaves at zero
    desc = make_cs_job(2, 4, 5, 24, 0, qm, 1 << 2);
    submit_reserved(desc, job, JobDescError, int'(DescPriorBase), 64'h3a);
    jobs.push_back(job);
    bad.push_back(desc);

    // a good job with two sets behind them
    desc = make_cs_job(2, 4, 5, 24, 0, qm, 1 << 2);
    cs_submit_drawn(desc, 2300, job);
    jobs.push_back(job);
    expect_codes(jobs);
    run_jobs(jobs.size(), job, jobs.size() - 1);
    foreach (bad[i]) cs_untouched(bad[i], $sformatf("bad descriptor %0d", i));
  endtask

  // a job of a descriptor error reads no estimate of any set, no sample and writes no LLR
  function automatic void cs_untouched(lup_job_desc desc, string what);
    bit touched = read_meets(desc.h_base, desc.h_base + desc.h_bytes());
    for (int s = 0; s < desc.symbols; s++)
      touched |= read_meets(desc.y_addr(s, 0), desc.y_addr(s, desc.nsc));
    for (int u = 0; u < desc.users; u++)
      touched |= write_meets(desc.llr_base[u], desc.llr_base[u] + desc.llr_bytes(u));
    expect_true(!touched, $sformatf("%s: the job read or wrote its buffers", what));
  endfunction

  // A last set of one symbol, S = 1, and two sets of one symbol each, back to back.
  task automatic test_cs_short_sets();
    int qm[MaxUsers] = '{8, 6, 4, 2, 0, 0, 0, 0};
    lup_job_desc desc;
    lup_sb_job job;
    engine_init(0);
    desc = make_cs_job(4, 13, 15, 36, 0, qm, 1 << 12);
    cs_submit_drawn(desc, 2400, job);
    desc = make_cs_job(4, 1, 5, 24, 0, qm, 0);
    cs_submit_drawn(desc, 2401, job);
    desc = make_cs_job(4, 2, 5, 36, 0, qm, 1 << 1);
    cs_submit_drawn(desc, 2402, job);
    desc = make_cs_job(4, 5, 15, 24, 0, qm, (1 << 2) | (1 << 4));
    cs_submit_drawn(desc, 2403, job);
    run_jobs(4, job, 3);
  endtask

  // The first stride-15 group-segment after reset takes pair 0, so the partial last group of
  // a one-set job of two groups is served by pair 1. A three-set job of two groups follows, whose
  // group-segments alternate between the pairs.
  task automatic test_cs_partial_pair();
    int qm[MaxUsers] = '{4, 8, 6, 2, 0, 0, 0, 0};
    lup_job_desc desc;
    lup_sb_job job;
    engine_init(0);
    desc = make_cs_job(4, 3, 15, 24, 0, qm, 0);
    cs_submit_drawn(desc, 2500, job);
    desc = make_cs_job(4, 3, 15, 24, 0, qm, (1 << 1) | (1 << 2));
    cs_submit_drawn(desc, 2501, job);
    run_jobs(2, job, 1);
  endtask

  // back-to-back jobs whose set count and stride differ, under write backpressure
  task automatic test_cs_stride_backpressure();
    int qm_a[MaxUsers] = '{8, 2, 4, 0, 0, 0, 0, 0};
    int qm_b[MaxUsers] = '{4, 4, 6, 8, 2, 0, 0, 0};
    lup_sb_job job;
    mem_cfg.write_latency = 300;
    mem_cfg.drop_period = 3;
    engine_init(0);
    cs_submit_drawn(make_cs_job(3, 13, 5, 36, 0, qm_a, EverySymbol), 2600, job);
    cs_submit_drawn(make_cs_job(5, 6, 15, 48, 0, qm_b, 1 << 3), 2601, job);
    cs_submit_drawn(make_cs_job(3, 4, 5, 24, 0, qm_a, 0), 2602, job);
    cs_submit_drawn(make_cs_job(5, 5, 15, 24, 0, qm_b, 16'h001e), 2603, job);
    run_jobs(4, job, 3);
  endtask

  // A read error on the last H segment of a one-group job with four sets. The read port takes
  // no burst from the second descriptor fetch until SQ_HEAD shows that the next job has its
  // slot, so that the job's H bursts and the next job's first one leave together, a read
  // latency before the error beat. Both jobs' H bursts fit the H ring and the outstanding limit.
  task automatic test_cs_read_error();
    int qm[MaxUsers] = '{6, 4, 8, 2, 0, 0, 0, 0};
    int users = Users > 8 ? 4 : 2;
    int sets = 4;
    lup_job_desc first;
    lup_job_desc second;
    lup_plant plant;
    lup_sb_job job;
    longint unsigned fetches;
    longint unsigned deadline;
    longint unsigned released;
    logic [31:0] head;
    int key;

    first = make_cs_job(users, 13, 5, 12, 0, qm, (1 << 3) | (1 << 6) | (1 << 9));
    second = make_cs_job(users, 2, 15, 36, 0, qm, 1 << 1);
    plant = cs_plant(first, 2700);
    plant.build(first, mem_cfg.mem);
    plant = cs_plant(second, 2701);
    plant.build(second, mem_cfg.mem);
    key = job_key(second);
    mem_cfg.add_error_range(1'b0, first.h_addr(first.basepoints() - 1, users - 1, sets - 1),
                            VectorBytes);
    expect_true(first.sets() == sets, $sformatf("the job has %0d sets", first.sets()));

    engine_init(0);
    submit(first, null, job, JobReadError);
    submit(second, plant, job);
    fetches = desc_ar_count;
    doorbell();
    while (desc_ar_count < fetches + 2) @(negedge clk);
    mem_cfg.stall_reads = 1'b1;
    deadline = cycle + 20 * longint'(mem_cfg.read_latency);
    do u_apb.read_ok(RegSqHead, head); while (int'(head[5:0]) != sq_tail && cycle < deadline);
    expect_true(int'(head[5:0]) == sq_tail,
                "the next job took no slot while the read port was held");
    mem_cfg.stall_reads = 1'b0;
    released = cycle;
    drain(2);
    check_idle(job, 1);

    $display("%s: read port released in cycle %0d, next job's first H read in %0d, error in %0d",
             test_name, released, first_h_read.exists(key) ? first_h_read[key] : 0,
             read_error_cycle);
    expect_true(mem_cfg.read_errors_sent > 0, "no read error was sent");
    expect_true(read_error_cycle != 0 && first_h_read.exists(key) &&
                first_h_read[key] < read_error_cycle,
                "the error came before the next job's H read");
  endtask

  // abort once the H data of set 1 has been read, then a restart with sets
  task automatic test_cs_abort();
    int qm[MaxUsers] = '{8, 8, 0, 0, 0, 0, 0, 0};
    lup_job_desc first = make_cs_job(2, 13, 5, 96, 0, qm, EverySymbol);
    lup_plant plant = cs_plant(first, 2800);
    lup_job_desc second;
    lup_sb_job job;
    logic [31:0] value;
    plant.build(first, mem_cfg.mem);
    watch_lo = first.h_addr(0, 0, 1);
    watch_hi = first.h_addr(0, 0, 2);
    engine_init(0);
    submit(first, null, job, JobAborted);
    doorbell();
    while (watch_ar_cycle == 0 && !irq) @(negedge clk);
    expect_true(watch_ar_cycle != 0, "the job ended before it read the H data of set 1");
    while (cycle < watch_ar_cycle + longint'(mem_cfg.read_latency) + 2 * FrameCycles && !irq)
      @(negedge clk);
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlAbort));
    drain(1);
    reg_check(RegHaltCause, 32'd1, 32'hff, "HALT_CAUSE after abort");
    u_apb.read_ok(RegStatus, value);
    expect_true(!value[CtrlEnable] && value[StatusHalted] && !value[StatusBusy], $sformatf(
                "STATUS 0x%08x after abort", value));

    u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
    second = make_cs_job(2, 3, 15, 48, 0, qm, 1 << 2);
    cs_submit_drawn(second, 2801, job);
    doorbell();
    drain(1);
    check_idle(job, 1, 1);
  endtask

  // interference vectors with three sets, the interferers moving as the users do
  task automatic test_cs_irc();
    int qm[MaxUsers] = '{8, 6, 4, 8, 6, 4, 8, 6};
    int users = Users > 8 ? 8 : 4;
    int interferers = Users > 8 ? 4 : 2;
    lup_job_desc desc = make_cs_job(users, 6, 5, 36, 0, qm, (1 << 2) | (1 << 4));
    lup_plant plant = cs_plant(desc, 2900);
    lup_sb_job job;
    desc.interferers = interferers;
    plant.build(desc, mem_cfg.mem);
    engine_init(0);
    check_irc_build();
    submit(desc, plant, job);
    run_jobs(1, job, 0);
  endtask

  // Two users on one beam with no noise in set 0 only: set 0 is the channel at symbol 0,
  // where the users are equal, and the later sets see them apart by their own Doppler shifts.
  task automatic test_cs_rank_deficient();
    int qm[MaxUsers] = '{4, 4, 0, 0, 0, 0, 0, 0};
    lup_job_desc desc = make_cs_job(2, 6, 5, 24, 0, qm, (1 << 1) | (1 << 3));
    lup_plant plant = cs_plant(desc, 3000);
    lup_sb_job job;
    plant.same_beam_users = 1;
    plant.same_beam_apart = 1'b1;
    plant.noiseless = 1'b1;
    plant.perfect_estimate = 1'b1;
    plant.build(desc, mem_cfg.mem);
    expect_true(desc.noise_var == 0, "noise variance is not zero");
    engine_init(0);
    submit(desc, null, job);
    $display("%s: %0d pivots floored in the model over %0d basepoints of %0d sets", test_name,
             job.result.floors, desc.basepoints(), desc.sets());
    expect_true(job.result.floors > 0, "the model floors no pivot, so the case is not exercised");
    expect_true(job.result.floors <= longint'(desc.basepoints()),
                "the model floors more pivots than set 0 has basepoints, so later sets floor too");
    run_jobs(1, job, 0);
  endtask

  // A 16-layer job with a set at every symbol gives one Y frame per group-segment, a unit period
  // apart, and its four H frames go out back to back on the matrix port in between. With the
  // reads and write responses held, the staged segments still give Y frames whose spacing
  // exceeds the limit, and only the H frames between them restart the count. The watchdog must
  // not expire before the staged matrices run out, and the job then times out.
  // The limit follows the unit period P, measured between the first LLR writes of the symbols
  // before the hold. The count restarts at most P - 3 x 64 + 5 cycles apart while H frames go,
  // and a Y gap is only counted above the limit + 5 + SegmentSlack, so the limit is placed in
  // the middle of that 150-cycle window, 75 cycles from either side.
  localparam longint unsigned HFramesSpan = 3 * FrameCycles - 5;
  localparam longint unsigned ExpirySlack = 5 + SegmentSlack;
  localparam longint unsigned WdogMargin = 50;
  localparam longint unsigned SegmentBudget = UnitPeriod + HWaitCycles + SegmentSlack;

  task automatic test_l16_wdog_matrix();
    int qm[MaxUsers] = '{2, 2, 2, 2, 2, 2, 2, 2};
    int limit = 0;
    lup_job_desc desc;
    lup_plant plant;
    lup_sb_job job;
    logic [31:0] value;
    longint unsigned stall_at;
    longint unsigned expired_at;
    longint unsigned quiet_from;
    longint unsigned writes[$];
    longint unsigned period_min = 0;
    longint unsigned period_max = 0;
    longint unsigned low;
    longint unsigned high;
    int spanned;

    void'($value$plusargs("wdog_limit=%d", limit));
    expect_true(Users > 8, "the matrix port is a part of the 16-layer build");
    desc = make_cs_job(4, 13, 5, 48, 0, qm, EverySymbol);
    plant = cs_plant(desc, 2300);
    plant.build(desc, mem_cfg.mem);
    mem_cfg.read_latency = 40;
    mem_cfg.write_latency = 20;
    mem_cfg.drop_period = 0;
    engine_init(32'(2 * SegmentBudget));
    u_apb.write_ok(RegIrqEnable, 32'((1 << IrqHalt) | (1 << IrqWdog)));
    cs_aw_cycle.delete();
    cs_aw_lo.delete();
    cs_aw_hi.delete();
    cs_aw_log = 1'b1;
    submit(desc, null, job, JobTimeout);
    doorbell();

    // reads and write responses stop once the group-segments follow at their own pace
    while (chunk_write_cycle(desc, 0, 3) == 0 && irq_rise_cycle == 0) @(negedge clk);
    mem_cfg.stall_read_data = 1'b1;
    mem_cfg.stall_write_resp = 1'b1;
    stall_at = cycle;

    // unit period from the symbols written so far
    for (int s = 0; s < 3; s++) begin
      longint unsigned gap = chunk_write_cycle(desc, 0, s + 1) - chunk_write_cycle(desc, 0, s);
      expect_true(chunk_write_cycle(desc, 0, s) != 0 && gap <= SegmentBudget, $sformatf(
                  "symbols %0d and %0d of group 0 written %0d cycles apart", s, s + 1, gap));
      if (period_min == 0 || gap < period_min) period_min = gap;
      if (gap > period_max) period_max = gap;
    end
    low = period_max - HFramesSpan;
    high = period_min - ExpirySlack;
    expect_true(high >= low + 2 * WdogMargin, $sformatf(
                "unit period of %0d to %0d cycles leaves a limit window of %0d to %0d", period_min,
                period_max, low, high));
    if (limit == 0) limit = int'((low + high) / 2);
    $display("%s: unit period %0d to %0d cycles, limit %0d between %0d and %0d", test_name,
             period_min, period_max, limit, low, high);
    u_apb.write_ok(RegWdogLimit, 32'(limit));
    while (irq_rise_cycle <= stall_at && cycle < stall_at + 30000) @(negedge clk);
    expect_true(irq_rise_cycle > stall_at, "the watchdog never expired with the reads held");
    expired_at = irq_rise_cycle - 1;
    quiet_from = last_r_cycle > last_b_cycle ? last_r_cycle : last_b_cycle;
    cs_aw_log = 1'b0;

    // A chunk is written within the tail budget of its frame, so a frame whose first write
    // comes more than that after the last R beat and B response was issued on a quiet bus.
    for (int s = 0; s < int'(desc.symbols); s++) writes.push_back(chunk_write_cycle(desc, 0, s));
    spanned = 0;
    for (int s = 0; s + 1 < int'(desc.symbols); s++) begin
      if (writes[s] != 0 && writes[s+1] != 0 && writes[s] > quiet_from + CsTailBudget &&
          writes[s+1] - writes[s] > longint'(limit) + 5 + SegmentSlack)
        spanned++;
    end
    $display("%s: bus quiet from cycle %0d, watchdog set in cycle %0d, limit %0d", test_name,
             quiet_from, expired_at, limit);
    foreach (writes[s])
      if (writes[s] != 0) $display("%s: first LLR write of symbol %0d in cycle %0d", test_name, s,
                                   writes[s]);
    expect_true(spanned >= 2, $sformatf(
                "%0d gaps between Y frames above the limit on a quiet bus, expected at least 2",
                spanned));
    foreach (writes[s])
      expect_true(writes[s] == 0 || writes[s] < expired_at, $sformatf(
                  "symbol %0d written in cycle %0d after the expiry in cycle %0d", s, writes[s],
                  expired_at));

    u_apb.read_ok(RegStatus, value);
    expect_true(value[StatusHung] && !value[CtrlEnable], $sformatf(
                "STATUS 0x%08x after the expiry", value));
    mem_cfg.stall_read_data = 1'b0;
    mem_cfg.stall_write_resp = 1'b0;
    take_completions(1);
    check_wdog_halt(1, "after the matrices ran out");
  endtask
