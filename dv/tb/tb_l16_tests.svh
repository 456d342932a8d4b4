  // tests of the 16-layer build

  localparam int unsigned PeriodBudget = 900;
  localparam int unsigned LlrQueueCredit = 64;
  localparam longint unsigned BurstBoundary = 4096;

  // Y and H reads of one watched job, by group
  bit              group_watch;
  lup_job_desc     watched;
  int              watched_group_of_point[$];
  longint unsigned y_first_read          [int];
  longint unsigned y_bytes_read          [int];
  int              y_lowest_open;
  int              h_ahead_hits;
  logic            h_read_ahead_of_y;

  // descriptor fetches, address and length
  longint unsigned desc_fetch_addr       [$];
  int              desc_fetch_len        [$];

  initial begin
    group_watch = 1'b0;
    h_ahead_hits = 0;
    h_read_ahead_of_y = 1'b0;
  end

  function automatic void watch_groups(lup_job_desc desc);
    watched = desc;
    watched_group_of_point.delete();
    for (int g = 0; g < desc.groups(); g++)
    for (int i = 0; i < desc.group_basepoints(g); i++) watched_group_of_point.push_back(g);
    y_first_read.delete();
    y_bytes_read.delete();
    y_lowest_open = 0;
    h_ahead_hits  = 0;
    group_watch   = 1'b1;
  endfunction

  function automatic longint unsigned group_y_bytes(int g);
    return longint'(watched.symbols) * longint'(watched.group_lanes(g)) * longint'(VectorBytes);
  endfunction

  function automatic bit group_read(int g);
    if (g >= watched.groups() || !y_bytes_read.exists(g)) return 1'b0;
    return y_bytes_read[g] >= group_y_bytes(g);
  endfunction

  // group of a read beat of the watched job, or -1
  function automatic int y_group(longint unsigned addr);
    longint unsigned offset;
    if (addr < watched.y_base) return -1;
    offset = addr - watched.y_base;
    if (offset / watched.y_pitch >= longint'(watched.symbols)) return -1;
    offset = offset % watched.y_pitch;
    if (offset >= longint'(watched.nsc) * VectorBytes) return -1;
    return int'(offset / VectorBytes) / int'(lup_dv_pkg::Lanes);
  endfunction

  function automatic int h_group(longint unsigned addr);
    longint unsigned point;
    int index;
    if (addr < watched.h_base) return -1;
    point = (addr - watched.h_base) /
        (longint'(VectorBytes) * longint'(watched.columns()));
    if (point >= longint'(watched_group_of_point.size())) return -1;
    index = int'(point);
    return watched_group_of_point[index];
  endfunction

  always @(negedge clk) begin : l16_read_monitor
    h_read_ahead_of_y = 1'b0;
    if (rst_n && rd_req.ar_valid && rd_rsp.ar_ready) begin
      longint unsigned addr;
      int h;
      addr = longint'(rd_req.ar.addr);
      if (in_sq_ring(addr)) begin
        desc_fetch_addr.push_back(addr);
        desc_fetch_len.push_back(int'(rd_req.ar.len));
      end
      if (group_watch) begin
        h = h_group(addr);
        for (int beat = 0; beat <= int'(rd_req.ar.len); beat++) begin
          int g;
          g = y_group(addr + longint'(beat) * (RdDataWidth / 8));
          if (g < 0) continue;
          if (!y_first_read.exists(g)) y_first_read[g] = cycle;
          if (!y_bytes_read.exists(g)) y_bytes_read[g] = 0;
          y_bytes_read[g] += RdDataWidth / 8;
        end
        while (group_read(y_lowest_open)) y_lowest_open++;

        // matrices of a later group fetched while Y of an earlier group is still read
        if (h > y_lowest_open && y_first_read.exists(y_lowest_open)) begin
          h_read_ahead_of_y = 1'b1;
          h_ahead_hits++;
        end
      end
    end
  end

  l16_h_read_ahead_of_y_c :
  cover property (@(posedge clk) disable iff (!rst_n) h_read_ahead_of_y);

  // first Y read of each group, taken as the start of its period
  task automatic report_periods(longint unsigned elapsed);
    int groups = watched.groups();
    longint unsigned widest = 0;
    int widest_at = 0;
    real steady;
    for (int g = 1; g < groups; g++) begin
      longint unsigned gap;
      if (!y_first_read.exists(g) || !y_first_read.exists(g - 1)) continue;
      gap = y_first_read[g] - y_first_read[g-1];
      if (gap > widest) begin
        widest = gap;
        widest_at = g;
      end
    end
    if (groups < 3 || !y_first_read.exists(1) || !y_first_read.exists(groups - 1)) begin
      expect_true(1'b0, "the Y reads of the job were not seen");
      return;
    end
    steady = real'(y_first_read[groups-1] - y_first_read[1]) / real'(groups - 2);
    $display("%s: %0d groups, %.1f cycles per group from the doorbell, budget %0d", test_name,
             groups, real'(elapsed) / real'(groups), PeriodBudget);
    $display("%s: %.1f cycles per group between the first Y reads of groups 1 and %0d, budget %0d",
             test_name, steady, groups - 1, PeriodBudget);
    $display(
        "%s: longest gap %0d cycles before group %0d, first Y read %0d cycles after the doorbell",
        test_name, widest, widest_at, y_first_read[0] - doorbell_cycle);
    $display("%s: %0d H bursts of a later group read while Y of an earlier group was read",
             test_name, h_ahead_hits);
    expect_true(steady <= real'(PeriodBudget),
                $sformatf("steady period of %.1f cycles per group", steady));
    expect_true(real'(elapsed) <= real'(PeriodBudget) * real'(groups),
                $sformatf("%0d cycles for %0d groups", elapsed, groups));
  endtask

  // FR1 carrier with every user slot of the build, stride from +stride
  task automatic test_l16_carrier();
    int qm[MaxUsers] = '{8, 8, 8, 8, 8, 8, 8, 8};
    int stride = 5;
    int nsc = 3276;
    lup_job_desc desc;
    lup_plant plant;
    longint unsigned elapsed;
    void'($value$plusargs("stride=%d", stride));
    void'($value$plusargs("nsc=%d", nsc));
    desc = make_job(int'(Users), 13, stride, nsc, 0, qm);
    plant = draw(desc, 3);
    plant.spacing_hz = 30.0e3;
    plant.delay_spread_s = 100.0e-9;
    plant.build(desc, mem_cfg.mem);
    mem_cfg.read_latency = 200;
    mem_cfg.drop_period  = 8;
    watch_groups(desc);

    run_carrier(desc, plant, Fr1CarrierLimit, elapsed);
    $display("%s: peak outstanding %0d reads, %0d writes", test_name, mem_cfg.peak_read_outstanding,
             mem_cfg.peak_write_outstanding);
    report_periods(elapsed);
    expect_true(Users == 16, "the carrier runs on the 16-layer build");
  endtask

  // user counts back to back, each job longer than the LLR queue's credit in Y frames
  task automatic test_l16_users();
    int counts[5] = '{1, 7, 8, 15, 16};
    int symbols[5] = '{13, 5, 4, 3, 3};
    int nsc[5] = '{96, 48, 48, 36, 36};
    int pattern[MaxUsers] = '{2, 8, 4, 6, 8, 2, 6, 4};
    lup_sb_job job;
    engine_init(0);
    for (int j = 0; j < 5; j++) begin
      int qm[MaxUsers];
      lup_job_desc desc;
      lup_plant plant;
      foreach (qm[u]) qm[u] = pattern[(u+j)%MaxUsers];
      desc = make_job(counts[j], symbols[j], j % 2 == 0 ? 5 : 15, nsc[j], 0, qm);
      expect_true(
          desc.groups() * desc.symbols * desc.users > int'(LlrQueueCredit), $sformatf(
          "job %0d of %0d users has only %0d Y frames", j, desc.users, desc.groups() * desc.symbols));
      plant = draw(desc, 1600 + j);
      plant.snr_db = 15.0;
      plant.est_snr_db = 15.0;
      plant.build(desc, mem_cfg.mem);
      submit(desc, plant, job);
    end
    run_jobs(5, job, 4);
  endtask

  // Descriptors in the last 256 bytes below each 4 KB boundary of the ring, and SQ_BASE
  // written with bit 7 set, which the 256-byte alignment drops.
  task automatic test_l16_ring_4k();
    int entries[4] = '{15, 31, 47, 63};
    int users[5] = '{16, 9, 12, 16, 3};
    int qm[MaxUsers] = '{4, 8, 2, 6, 6, 2, 8, 4};
    lup_sb_job job;
    logic [31:0] value;
    expect_true(SqBase % BurstBoundary == 0, "the ring base is not on a 4 KB boundary");
    engine_init(0);
    u_apb.write_ok(RegCtrl, 32'h0);
    u_apb.write_ok(RegSqBaseLo, SqBase[31:0] | 32'h80);
    reg_check(RegSqBaseLo, SqBase[31:0], '1, "SQ_BASE_LO written with bit 7 set");
    desc_fetch_addr.delete();
    desc_fetch_len.delete();

    for (int j = 0; j < 5; j++) begin
      lup_job_desc desc = make_job(users[j], 2, j % 2 == 0 ? 5 : 15, 48, 0, qm);
      lup_plant plant = draw(desc, 1700 + j);
      plant.build(desc, mem_cfg.mem);

      // the last job follows entry 63 after the wrap
      if (j < 4) begin
        u_apb.write_ok(RegCtrl, 32'h0);
        wait_status(32'(1 << StatusBusy), 32'h0, 20000, "before the ring is placed");
        u_apb.write_ok(RegSqTail, 32'(entries[j]));
        u_apb.write_ok(RegSqHead, 32'(entries[j]));
        reg_check(RegSqHead, 32'(entries[j]), '1, "SQ_HEAD placed while disabled");
        sq_tail = entries[j];
        u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
      end
      submit(desc, plant, job);
      doorbell();
      drain(1);
    end
    check_idle(job, 4);

    expect_true(desc_fetch_addr.size() == 5, $sformatf(
                "%0d descriptor fetches for 5 jobs", desc_fetch_addr.size()));
    foreach (desc_fetch_addr[i]) begin
      longint unsigned expected = SqBase + longint'(i < 4 ? entries[i] : 0) * DescBytes;
      expect_true(desc_fetch_addr[i] == expected && desc_fetch_len[i] == 1, $sformatf(
                  "descriptor fetch %0d at 0x%012x with ARLEN %0d, expected 0x%012x with ARLEN 1",
                  i,
                  desc_fetch_addr[i],
                  desc_fetch_len[i],
                  expected
                  ));
      if (i < 4)
        expect_true((desc_fetch_addr[i] + DescBytes) % BurstBoundary == 0, $sformatf(
                    "entry %0d does not end on a 4 KB boundary", entries[i]));
    end
  endtask

  // users 0 and 1 on one beam among every user slot, no noise, exact estimates
  task automatic test_l16_rank_deficient();
    int qm[MaxUsers] = '{4, 4, 2, 6, 8, 2, 4, 6};
    run_rank_deficient(int'(Users), qm, 1800);
  endtask

  // one resource block with every user slot, then with one user at stride 15
  task automatic test_l16_one_rb();
    int qm[MaxUsers] = '{2, 4, 6, 8, 8, 6, 4, 2};
    lup_job_desc full = make_job(int'(Users), 1, 5, 12, 0, qm);
    lup_job_desc single = make_job(1, 13, 15, 12, 0, qm);
    lup_plant plant = draw(full, 1900);
    lup_sb_job job;
    plant.build(full, mem_cfg.mem);
    engine_init(0);
    submit(full, plant, job);
    submit_drawn(single, 1901, job);
    run_jobs(2, job, 1);
  endtask

  // the checks of every build, then the limits of the 16-layer descriptor
  task automatic test_l16_desc_errors();
    int qm[MaxUsers] = '{2, 4, 6, 8, 8, 6, 4, 2};
    int first_sequence;
    lup_job_desc desc;
    lup_sb_job job;
    test_desc_errors();
    first_sequence = int'(DescReserved) + 1;

    desc = make_job(int'(Users) + 1, 1, 5, 24, 0, qm);
    submit(desc, null, job, JobDescError, int'(DescUsers));

    desc = make_job(int'(Users), 1, 5, 24, 1, qm);
    submit(desc, null, job, JobDescError, int'(DescMode));

    desc = make_job(9, 1, 5, 24, 0, qm);
    desc.qm[12] = 2;
    submit(desc, null, job, JobDescError, int'(DescQm));

    desc = make_job(int'(Users), 1, 5, 24, 0, qm);
    desc.qm[15] = 3;
    submit(desc, null, job, JobDescError, int'(DescQm));

    desc = make_job(int'(Users), 1, 5, 24, 0, qm);
    desc.llr_base[14] = desc.llr_base[3] + desc.llr_bytes(3) - 1;
    submit(desc, null, job, JobDescError, int'(DescLlrOverlap));

    desc = make_job(int'(Users), 1, 5, 24, 0, qm);
    submit_reserved(desc, job, JobDescError, int'(DescReserved), 64'hc0);

    desc = make_job(int'(Users), 1, 5, 24, 0, qm);
    submit_reserved(desc, job, JobDescError, int'(DescReserved), 64'hff);

    // buffers of users 3 and 14 that touch without overlapping
    desc = make_job(int'(Users), 1, 5, 24, 0, qm);
    desc.llr_base[14] = desc.llr_base[3] + desc.llr_bytes(3);
    submit_drawn(desc, 2000, job);
    run_jobs(8, job, first_sequence + 7);
  endtask

  // BUILD, SQ_BASE alignment and the reset values, then a job from a base written with bit 7
  task automatic test_l16_regs();
    logic [31:0] value;
    logic slverr;
    int qm[MaxUsers] = '{8, 6, 4, 2, 2, 4, 6, 8};
    lup_job_desc desc;
    lup_sb_job job;

    check_reset_values("after power-up");
    u_apb.read_ok(RegBuild, value);
    expect_true(value == build_value() && value[31:6] == 26'(32'h1040_1019 >> 6) &&
                    value[4:0] == 5'h19, $sformatf(
                "BUILD reads 0x%08x, expected USERS 16, ANTENNAS 64, LANES 16, CSETS, IRC and VARIANT FR1, and SOFT %0d",
                value, BuildCfg.has_soft_input));
    u_apb.write_ok(RegBuild, 32'h0);
    reg_check(RegBuild, build_value(), '1, "BUILD after a write");

    u_apb.write_ok(RegSqBaseLo, 32'hffff_ffff);
    reg_check(RegSqBaseLo, 32'hffff_ff00, '1, "SQ_BASE_LO low bits");
    u_apb.write_ok(RegSqBaseLo, 32'h0000_0080);
    reg_check(RegSqBaseLo, 32'h0, '1, "SQ_BASE_LO with bit 7 alone");
    u_apb.write_ok(RegCqBaseLo, 32'hffff_ffff);
    reg_check(RegCqBaseLo, 32'hffff_ffe0, '1, "CQ_BASE_LO low bits");
    u_apb.write_ok(RegSqBaseHi, 32'hffff_ffff);
    reg_check(RegSqBaseHi, 32'h0000_ffff, '1, "SQ_BASE_HI upper bits");
    u_apb.write_ok(RegSqTail, 32'hffff_ffff);
    reg_check(RegSqTail, 32'h0000_003f, '1, "SQ_TAIL width");
    u_apb.write_ok(RegSqTail, 32'h0);
    u_apb.read(12'h05c, value, slverr);
    expect_true(slverr && value == 0, "read of 0x05c did not fail with zero data");

    engine_init(0);
    u_apb.write_ok(RegCtrl, 32'h0);
    u_apb.write_ok(RegSqBaseLo, SqBase[31:0] | 32'h80);
    reg_check(RegSqBaseLo, SqBase[31:0], '1, "SQ_BASE_LO written with bit 7 set");
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
    desc  = make_job(int'(Users), 1, 5, 12, 0, qm);
    submit_drawn(desc, 2100, job);
    run_jobs(1, job, 0);
  endtask

  // block and memory reset between the parts of a test, as after power-up
  task automatic restart_from_reset();
    logic [31:0] value;
    logic slverr;
    longint unsigned access;
    reset_block(1'b1, 1'b0, 4, 0, 0, 1'b0, value, slverr, access);
    mem_cfg.error_ranges.delete();
    mem_cfg.clear_counters();
    mem_cfg.stall_read_data = 1'b0;
    mem_cfg.stall_write_resp = 1'b0;
    mem_cfg.read_latency = 200;
    mem_cfg.write_latency = 50;
    mem_cfg.drop_period = 8;
    clear_port_events();
    check_reset_values("between the parts");
  endtask

  // the error tests of every build, each from reset
  task automatic test_l16_read_write_errors();
    test_read_error();
    restart_from_reset();
    test_write_error_all();
    restart_from_reset();
    test_cpl_write_error();
    restart_from_reset();
    test_desc_read_error();
  endtask

  // The second job's completion entry, at ring index 1, gets an error response. It shares its
  // 512-bit beat with entry 0, whose write has the beat's other strobes and no error. The
  // third job completes normally, takes index 1, and the engine halts. Entry 0 keeps its bytes.
  task automatic test_l16_cpl_error_odd();
    int qm[MaxUsers] = '{6, 4, 0, 0, 0, 0, 0, 0};
    lup_job_desc desc;
    lup_sb_job first;
    lup_sb_job second;
    lup_sb_job third;
    logic [7:0] entry0[CplEntryBytes];
    bit kept;
    logic [31:0] value;

    mem_cfg.read_latency = 40;
    engine_init(0);
    u_apb.write_ok(RegIrqEnable, 32'h7);
    mem_cfg.add_error_range(1'b1, CqBase + CplEntryBytes, CplEntryBytes, RespSlverr, 1);
    submit_small(1100, first);
    doorbell();
    drain(1);
    expect_true(cpl_b_errors == 0, "the entry at index 0 got the error of index 1");
    for (int i = 0; i < int'(CplEntryBytes); i++) entry0[i] = mem_cfg.mem.read8(CqBase + i);

    submit_small(1101, second);
    desc = make_job(2, 3, 5, 96, 0, qm);
    submit_drawn(desc, 1102, third);
    sb.lose_entry(second);
    doorbell();

    // while the third job runs, ENABLE clears and nothing of the failed entry shows
    while (cpl_b_errors == 0) @(negedge clk);
    do u_apb.read_ok(RegStatus, value); while (value[CtrlEnable] && cpl_b_count == 2);
    expect_true(cpl_b_count == 2, "the third entry was written before ENABLE cleared");
    expect_true(!value[CtrlEnable] && value[StatusBusy] && !value[StatusHalted], $sformatf(
                "STATUS 0x%08x after the entry error", value));
    reg_check(RegCqTail, 32'h1, '1, "CQ_TAIL after the entry error");
    reg_check(RegIrqStatus, 32'h0, '1, "IRQ_STATUS after the entry error");
    reg_check(RegLastStatus, 32'h8000_0000, '1, "LAST_STATUS after the entry error");
    reg_check(RegLastSequence, 32'h0, '1, "LAST_SEQUENCE after the entry error");
    reg_check(RegLastCookieLo, first.desc.cookie[31:0], '1, "LAST_COOKIE_LO after the entry error");

    wait_status(32'h3f, 32'(1 << StatusHalted), 50000, "after the entry error");
    expect_true(cpl_b_count == 3 && cpl_b_errors == 1, $sformatf(
                "%0d entry writes, %0d errors", cpl_b_count, cpl_b_errors));
    reg_check(RegCqTail, 32'h2, '1, "CQ_TAIL after the halt");
    reg_check(RegIrqStatus, 32'((1 << IrqDone) | (1 << IrqHalt)), '1, "IRQ_STATUS after the halt");
    reg_check(RegHaltCause, 32'd3, 32'hff, "HALT_CAUSE after the entry error");
    reg_check(RegLastSequence, 32'h2, '1, "LAST_SEQUENCE after the halt");
    reg_check(RegLastStatus, 32'h8002_0000, '1, "LAST_STATUS after the halt");
    reg_check(RegLastCookieLo, third.desc.cookie[31:0], '1, "LAST_COOKIE_LO after the halt");
    take_completions(1);
    kept = 1'b1;
    for (int i = 0; i < int'(CplEntryBytes); i++)
      if (mem_cfg.mem.read8(CqBase + i) != entry0[i]) kept = 1'b0;
    expect_true(kept, "entry 0 changed after the error at index 1");
    u_apb.write_ok(RegIrqStatus, 32'h7);

    // a restart writes the next entry at index 2, in the lower half of the next beat
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
    submit_small(1103, first);
    run_jobs(1, first, 3, 3);
  endtask
