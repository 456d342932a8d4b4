  // cycle-exact stimulus

  // waits for the low half of cycle target, which must lie ahead
  task automatic to_cycle(longint unsigned target);
    if (cycle > target || (cycle == target && clk))
      $fatal(1, "%s: cycle %0d has passed, now %0d", test_name, target, cycle);
    while (cycle < target || clk) @(negedge clk);
  endtask

  // an APB transfer whose access phase is cycle target
  task automatic apb_at(input longint unsigned target, input logic write,
                        input logic [ApbAddrWidth-1:0] addr, input logic [31:0] wdata,
                        output logic [31:0] rdata, output logic slverr,
                        input logic [3:0] strb = '1);
    to_cycle(target - 2);
    u_apb.transfer(addr, write, wdata, strb, rdata, slverr);
  endtask

  // The hold of completion AWs gates AWREADY without a register, so it changes only at the
  // falling edge, away from the edge where both sides sample the handshake.
  task automatic set_cpl_hold(input bit value);
    @(negedge clk);
    hold_cpl_aw = value;
  endtask

  // polls STATUS until the masked bits match
  task automatic wait_status(input logic [31:0] mask, input logic [31:0] value,
                             input int unsigned limit, input string what);
    logic [31:0] status;
    longint unsigned start = cycle;
    forever begin
      u_apb.read_ok(RegStatus, status);
      if ((status & mask) == value) break;
      if (cycle > start + limit) begin
        expect_true(1'b0, $sformatf("%s: STATUS 0x%08x after %0d cycles", what, status, limit));
        break;
      end
      repeat (8) @(negedge clk);
    end
  endtask

  // checks count completion entries in order, freeing them and clearing DONE as it goes
  task automatic take_completions(input int count, input int unsigned limit = 100000);
    int done = 0;
    int taken;
    longint unsigned start = cycle;
    while (done < count) begin
      take_entries(count - done, taken);
      done += taken;
      u_apb.write_ok(RegIrqStatus, 32'(1 << IrqDone));
      if (done < count) begin
        if (cycle > start + limit) begin
          expect_true(1'b0, $sformatf("%0d of %0d completions after %0d cycles", done, count, limit
                      ));
          break;
        end
        repeat (16) @(negedge clk);
      end
    end
  endtask

  // a small job with a plant slot behind it
  task automatic submit_small(input int salt, output lup_sb_job job, input int users = 1,
                              input int symbols = 1, input int nsc = 12, input int stride = 5);
    int qm[MaxUsers] = '{2, 4, 6, 8, 2, 4, 6, 8};
    lup_job_desc desc = make_job(users, symbols, stride, nsc, 0, qm);
    submit_drawn(desc, salt, job);
  endtask

  // every register at its reset value
  task automatic check_reset_values(input string when);
    logic [31:0] build;
    logic [31:0] expected = build_value();
    reg_check(RegId, IdValue, '1, {"ID ", when});
    u_apb.read_ok(RegBuild, build);
    expect_true(build == expected, $sformatf(
                "BUILD 0x%08x %s", build, when));
    foreach (ZeroAtReset[i])
      reg_check(ZeroAtReset[i], 32'h0, '1, $sformatf("register 0x%03x %s", ZeroAtReset[i], when));
    expect_true(irq === 1'b0, {"irq high ", when});
  endtask

  // ports right after an asynchronous assertion of rst_ni, before any clock edge
  function automatic void check_ports_quiet(string when);
    expect_true(
        apb_rsp.pready === 1'b0 && rd_req.ar_valid === 1'b0 && rd_req.r_ready === 1'b0 &&
                wr_req.aw_valid === 1'b0 && wr_req.w_valid === 1'b0 && wr_req.b_ready === 1'b0,
        $sformatf(
        "%s: PREADY %b ARVALID %b RREADY %b AWVALID %b WVALID %b BREADY %b",
        when,
        apb_rsp.pready,
        rd_req.ar_valid,
        rd_req.r_ready,
        wr_req.aw_valid,
        wr_req.w_valid,
        wr_req.b_ready
        ));
  endfunction

  // the scoreboard forgets the jobs that a reset lost
  function automatic void forget_jobs();
    foreach (sb.pending[i]) mem_cfg.shadow.remove_job(sb.pending[i].number);
    sb.pending.delete();
    sb.next_sequence = 0;
    sb.cq_first = -sb.jobs_submitted;
  endfunction

  // Resets the block in the low half of a cycle, alone or with the memory, and releases it
  // at the falling edge of cycle release_at. An APB transfer can be placed with its access
  // phase in cycle access; it completes in the later of that cycle and the first cycle
  // after the block leaves reset. It reads ID or writes WDOG_LIMIT unless told otherwise.
  task automatic reset_block(
      input bit with_memory, input bit place_access, input longint unsigned release_delay,
      input longint signed offset, input longint unsigned latency, input bit write,
      output logic [31:0] rdata, output logic slverr, output longint unsigned access,
      input logic [ApbAddrWidth-1:0] read_addr = RegId,
      input logic [ApbAddrWidth-1:0] write_addr = RegWdogLimit,
      input logic [31:0] wdata = 32'h0000_5a5a);
    longint unsigned release_at;
    int leaves = reset_leaves;
    block_reset_alone = !with_memory;
    @(negedge clk);
    #(ClockHalf / 2);
    rst_n = 1'b0;
    #1;
    check_ports_quiet(with_memory ? "reset in traffic" : "reset of the block alone");
    release_at = cycle + release_delay;
    access = longint'(longint'(release_at + latency) + offset);
    rdata = '0;
    slverr = 1'b0;
    fork
      begin
        to_cycle(release_at);
        rst_n = 1'b1;
      end
      begin
        if (place_access) begin
          u_apb.allow_wait_states = 1'b1;
          if (write) apb_at(access, 1'b1, write_addr, wdata, rdata, slverr);
          else apb_at(access, 1'b0, read_addr, 32'h0, rdata, slverr);
          u_apb.allow_wait_states = 1'b0;
        end
      end
    join
    while (reset_leaves == leaves) @(negedge clk);
    block_reset_alone = 1'b0;
    forget_jobs();
  endtask

  // Resets of the block alone while idle and of block and memory in traffic, each with an APB
  // transfer whose access phase is swept across the cycles around the end of reset.
  task automatic test_reset_sweep();
    longint unsigned latency = reset_leave_cycle - reset_release_cycle;
    longint unsigned access;
    longint unsigned expected;
    logic [31:0] value;
    logic slverr;
    lup_sb_job job;
    int qm[MaxUsers] = '{4, 6, 0, 0, 0, 0, 0, 0};

    // readies of the memory stay high, so any valid in reset would make a handshake
    mem_cfg.drop_period  = 0;
    mem_cfg.read_latency = 40;
    expect_true(reset_leaves == 1, $sformatf("%0d ends of the power-up reset", reset_leaves));
    $display("%s: the block leaves reset %0d cycles after release", test_name, latency);

    for (int offset = -3; offset <= 2; offset++) begin
      for (int kind = 0; kind < 4; kind++) begin
        bit in_traffic = kind[0];
        bit write = kind[1];
        if (in_traffic) begin
          lup_job_desc desc = make_job(2, 13, 5, 96, 0, qm);
          engine_init(0);
          submit(desc, null, job, JobAborted);
          doorbell();
          while (mem_cfg.read_bursts < 6 || mem_cfg.write_bursts < 1) @(negedge clk);
        end else begin
          // state away from reset: a finished job, an idle abort and nonzero registers
          engine_init(0);
          u_apb.write_ok(RegIrqEnable, 32'h7);
          // The 16-layer build's basepoint units build for about 900 cycles with no bus
          // activity and no lane path frame, so its limit must stay above that.
          u_apb.write_ok(RegWdogLimit, Users > 8 ? 32'd7777 : 32'd777);
          submit_small(100 + offset, job);
          doorbell();
          drain(1);
          u_apb.write_ok(RegCtrl, 32'(1 << CtrlAbort));
          reg_check(RegHaltCause, 32'd1, 32'hff, "HALT_CAUSE before the reset");
        end

        reset_block(in_traffic, 1'b1, 6, offset, latency, write, value, slverr, access);
        expected = access > reset_leave_cycle ? access : reset_leave_cycle;
        $display("%s: %s reset, %s access in cycle %0d, reset left in %0d, PREADY in %0d",
                 test_name, in_traffic ? "traffic" : "idle", write ? "write" : "read", access,
                 reset_leave_cycle, apb_done_cycle);
        expect_true(reset_leave_cycle - reset_release_cycle == latency, $sformatf(
                    "the block left reset %0d cycles after release, %0d before",
                    reset_leave_cycle - reset_release_cycle,
                    latency
                    ));
        expect_true(apb_done_cycle == expected, $sformatf(
                    "access in cycle %0d, reset left in %0d: PREADY in %0d, expected %0d",
                    access,
                    reset_leave_cycle,
                    apb_done_cycle,
                    expected
                    ));
        expect_true(!slverr, "PSLVERR on the first access after reset");
        if (write) begin
          reg_check(RegWdogLimit, 32'h0000_5a5a, '1, "WDOG_LIMIT written across the reset");
          u_apb.write_ok(RegWdogLimit, 32'h0);
        end else begin
          expect_true(value == IdValue, $sformatf("ID reads 0x%08x across the reset", value));
        end
        check_reset_values($sformatf("after reset %0d, offset %0d", kind, offset));
      end
    end

    // the first burst software can start after reset, with ARREADY high throughout
    begin
      lup_job_desc desc;
      reset_block(1'b0, 1'b0, 3, 0, latency, 1'b0, value, slverr, access);
      engine_init(0);
      desc = make_job(2, 2, 5, 24, 0, qm);
      submit_drawn(desc, 120, job);
      run_jobs(1, job, 0);
    end
  endtask

  // irq follows IRQ_STATUS and IRQ_ENABLE one cycle later, and a W1C write of DONE swept
  // across the cycle in which hardware sets it
  task automatic test_w1c_race();
    lup_sb_job job;
    logic [31:0] value;
    logic slverr;
    longint unsigned rung;
    longint unsigned access;
    longint unsigned set_at;
    longint unsigned delay;
    int early = 0;
    int same = 0;
    int late = 0;

    mem_cfg.drop_period   = 0;
    mem_cfg.read_latency  = 30;
    mem_cfg.write_latency = 20;
    engine_init(0);

    // delay from the doorbell to the interrupt, and the fall of irq after a clear
    submit_bad(int'(DescStride), job);
    doorbell();
    rung = apb_done_cycle;
    while (irq_rise_cycle <= rung) @(negedge clk);
    delay  = irq_rise_cycle - rung;
    access = cycle + 4;
    apb_at(access, 1'b1, RegIrqStatus, 32'(1 << IrqDone), value, slverr);
    repeat (4) @(negedge clk);
    expect_true(irq_fall_cycle == access + 2, $sformatf(
                "DONE cleared in cycle %0d, irq fell in %0d", access, irq_fall_cycle));
    take_completions(1);

    // irq after IRQ_ENABLE is set and cleared with DONE pending
    u_apb.write_ok(RegIrqEnable, 32'h0);
    submit_bad(int'(DescMode), job);
    doorbell();
    rung = apb_done_cycle;
    do u_apb.read_ok(RegCqTail, value); while (int'(value[5:0]) == cq_head);
    repeat (4) @(negedge clk);
    expect_true(irq_rise_cycle <= rung && !irq, "irq high with IRQ_ENABLE clear");
    access = cycle + 4;
    apb_at(access, 1'b1, RegIrqEnable, 32'(1 << IrqDone), value, slverr);
    repeat (4) @(negedge clk);
    expect_true(irq_rise_cycle == access + 2, $sformatf(
                "IRQ_ENABLE set in cycle %0d, irq rose in %0d", access, irq_rise_cycle));
    access = cycle + 4;
    apb_at(access, 1'b1, RegIrqEnable, 32'h0, value, slverr);
    repeat (4) @(negedge clk);
    expect_true(irq_fall_cycle == access + 2, $sformatf(
                "IRQ_ENABLE cleared in cycle %0d, irq fell in %0d", access, irq_fall_cycle));
    u_apb.write_ok(RegIrqEnable, 32'(1 << IrqDone));
    take_completions(1);
    repeat (4) @(negedge clk);
    expect_true(!irq, "irq high after DONE was cleared");

    // The bit is set in the cycle before irq rises. A write in that cycle or earlier leaves it
    // set, and a later one clears it.
    for (int k = -4; k <= 3; k++) begin
      submit_bad(1 + (k + 4) % 12, job);
      doorbell();
      rung   = apb_done_cycle;
      access = rung + delay - 2 + longint'(k);
      apb_at(access, 1'b1, RegIrqStatus, 32'(1 << IrqDone), value, slverr);
      while (irq_rise_cycle <= rung && cycle < rung + 4 * delay) @(negedge clk);
      expect_true(irq_rise_cycle > rung, "no interrupt for the completion");
      set_at = irq_rise_cycle - 1;
      repeat (4) @(negedge clk);
      u_apb.read_ok(RegIrqStatus, value);
      $display("%s: W1C in cycle %0d, DONE set in %0d, DONE reads %0d", test_name, access, set_at,
               value[IrqDone]);
      if (access < set_at) begin
        expect_true(value[IrqDone] && irq, $sformatf(
                    "W1C in cycle %0d, DONE set in %0d: DONE %0d irq %0d, expected set",
                    access,
                    set_at,
                    value[IrqDone],
                    irq
                    ));
        if (access + 1 == set_at) same++;
        else early++;
      end else begin
        expect_true(!value[IrqDone] && !irq && irq_fall_cycle == access + 2, $sformatf(
                    "W1C in cycle %0d, DONE set in %0d: DONE %0d, irq fell in %0d",
                    access,
                    set_at,
                    value[IrqDone],
                    irq_fall_cycle
                    ));
        late++;
      end
      take_completions(1);
    end
    expect_true(
        early > 0 && same > 0 && late > 0, $sformatf(
        "sweep missed a case: %0d before, %0d in the same cycle, %0d after", early, same, late));
  endtask

  // Doorbells that fill the submission ring, one that passes the head, and a ring that
  // software keeps full while the block works through it
  task automatic test_ring_full();
    lup_sb_job job;
    logic [31:0] value;
    int submitted = 0;
    int completed = 0;
    int taken;
    int full_doorbells = 0;
    int total = 100;

    mem_cfg.read_latency  = 40;
    mem_cfg.write_latency = 30;
    engine_init(0);
    u_apb.write_ok(RegIrqEnable, 32'h0);
    u_apb.write_ok(RegCtrl, 32'h0);

    // every entry of the ring written, and a tail that passes the head
    for (int i = 0; i < int'(RingSize); i++) begin
      if (i % 16 == 5) submit_small(200 + i, job);
      else submit_bad(1 + i % 12, job);
    end
    expect_true(sq_tail == 0, "ring index did not wrap");
    u_apb.write_ok(RegSqTail, 32'(sq_tail));
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
    repeat (400) @(negedge clk);
    expect_true(desc_ar_count == 0, $sformatf(
                "%0d descriptors fetched from an empty ring", desc_ar_count));
    reg_check(RegSqHead, 32'h0, '1, "SQ_HEAD with the tail on the head");
    reg_check(RegStatus, 32'(1 << CtrlEnable), 32'h33f, "STATUS with the tail on the head");

    // 63 descriptors, a full ring, then the last one with the tail wrapping to 0
    u_apb.write_ok(RegSqTail, 32'(RingSize - 1));
    take_completions(int'(RingSize) - 1);
    reg_check(RegSqHead, 32'(RingSize - 1), '1, "SQ_HEAD after a full ring");
    expect_true(desc_ar_count == RingSize - 1, $sformatf(
                "%0d descriptors fetched from a full ring", desc_ar_count));
    u_apb.write_ok(RegSqTail, 32'h0);
    take_completions(1);
    reg_check(RegSqHead, 32'h0, '1, "SQ_HEAD after the ring wrapped");
    reg_check(RegCqTail, 32'h0, '1, "CQ_TAIL after the ring wrapped");
    expect_true(desc_ar_count == RingSize, $sformatf("%0d descriptors fetched", desc_ar_count));

    // software refills up to 63 entries whenever it looks, while the block fetches
    while (completed < total) begin
      int head;
      int room;
      u_apb.read_ok(RegSqHead, value);
      head = int'(value[5:0]);
      room = (head - sq_tail - 1 + int'(RingSize)) % int'(RingSize);
      if (room > total - submitted) room = total - submitted;
      if (room > 0) begin
        for (int i = 0; i < room; i++) begin
          if (submitted % 9 == 4) submit_small(300 + submitted, job);
          else submit_bad(1 + submitted % 12, job);
          submitted++;
        end
        u_apb.write_ok(RegSqTail, 32'(sq_tail));
        if (((head - sq_tail - 1 + int'(RingSize)) % int'(RingSize)) == 0) full_doorbells++;
      end
      take_entries(int'(RingSize), taken);
      completed += taken;
      repeat (20) @(negedge clk);
    end
    expect_true(full_doorbells > 0, "no doorbell filled the ring");
    reg_check(RegSqHead, 32'(sq_tail), '1, "SQ_HEAD at the end");
    $display("%s: %0d doorbells filled the ring", test_name, full_doorbells);
  endtask

  // aborts while idle: strobes, both CTRL bits at once, a disabled engine with a ring to
  // fetch, and a descriptor being fetched
  task automatic test_abort_idle();
    lup_sb_job job;
    lup_sb_job first;
    logic [31:0] value;
    logic [31:0] last_status;
    logic slverr;
    longint unsigned writes;
    int fetched;

    mem_cfg.read_latency = 40;
    engine_init(0);
    u_apb.write_ok(RegIrqEnable, 32'h7);
    submit_small(400, job);
    doorbell();
    drain(1);
    u_apb.read_ok(RegLastStatus, last_status);

    // the abort bit is in byte 0, so a write without its strobe does nothing
    u_apb.write(RegCtrl, 32'(1 << CtrlAbort), slverr, 4'b1110);
    reg_check(RegStatus, 32'(1 << CtrlEnable), 32'h3f, "STATUS after an abort without strobe");
    reg_check(RegHaltCause, 32'h0, 32'hff, "HALT_CAUSE after an abort without strobe");

    // enabled and idle: halted at once, no entry, no interrupt
    writes = mem_cfg.write_bursts;
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlAbort));
    reg_check(RegStatus, 32'(1 << StatusHalted), '1, "STATUS right after an idle abort");
    reg_check(RegCtrl, 32'h0, '1, "CTRL after an idle abort");
    reg_check(RegHaltCause, 32'd1, 32'hff, "HALT_CAUSE after an idle abort");
    reg_check(RegIrqStatus, 32'h0, '1, "IRQ_STATUS after an idle abort");
    reg_check(RegCqTail, 32'(cq_head), '1, "CQ_TAIL after an idle abort");
    reg_check(RegLastStatus, last_status, '1, "LAST_STATUS after an idle abort");
    reg_check(RegLastSequence, 32'h0, '1, "LAST_SEQUENCE after an idle abort");
    repeat (200) @(negedge clk);
    expect_true(mem_cfg.write_bursts == writes && !irq, "an idle abort wrote or interrupted");

    // both bits at once: aborts, and ENABLE ends clear
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
    reg_check(RegStatus, 32'(1 << CtrlEnable), '1, "STATUS after a restart");
    u_apb.write_ok(RegCtrl, 32'((1 << CtrlEnable) | (1 << CtrlAbort)));
    reg_check(RegStatus, 32'(1 << StatusHalted), '1, "STATUS after ENABLE and ABORT");
    reg_check(RegHaltCause, 32'd1, 32'hff, "HALT_CAUSE after ENABLE and ABORT");

    // disabled with descriptors waiting: nothing is fetched, the head stays
    fetched = int'(desc_ar_count);
    submit_small(401, first);
    doorbell();
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlAbort));
    repeat (300) @(negedge clk);
    expect_true(int'(desc_ar_count) == fetched, "a disabled engine fetched a descriptor");
    reg_check(RegSqHead, 32'(sq_tail - 1), '1, "SQ_HEAD after a disabled abort");
    reg_check(RegStatus, 32'(1 << StatusHalted), '1, "STATUS after a disabled abort");
    reg_check(RegIrqStatus, 32'h0, '1, "IRQ_STATUS after a disabled abort");

    // a descriptor in flight is dropped, and the head stays on it
    mem_cfg.stall_read_data = 1'b1;
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
    while (int'(desc_ar_count) == fetched) @(negedge clk);
    repeat (10) @(negedge clk);
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlAbort));
    repeat (20) @(negedge clk);
    mem_cfg.stall_read_data = 1'b0;
    wait_status(32'h3f, 32'(1 << StatusHalted), 2000, "abort during a descriptor fetch");
    repeat (100) @(negedge clk);
    reg_check(RegSqHead, 32'(sq_tail - 1), '1, "SQ_HEAD after an abort during a fetch");
    reg_check(RegCqTail, 32'(cq_head), '1, "CQ_TAIL after an abort during a fetch");
    reg_check(RegHaltCause, 32'd1, 32'hff, "HALT_CAUSE after an abort during a fetch");
    reg_check(RegIrqStatus, 32'h0, '1, "IRQ_STATUS after an abort during a fetch");
    expect_true(mem_cfg.write_bursts == writes, "an abort during a fetch wrote an entry");

    // restart: the descriptor is fetched again and runs
    fetched = int'(desc_ar_count);
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
    drain(1);
    expect_true(int'(desc_ar_count) == fetched + 1, "the dropped descriptor was not fetched again");

    // both bits while a job runs: the job is aborted and ENABLE ends clear
    begin
      int qm[MaxUsers] = '{6, 6, 0, 0, 0, 0, 0, 0};
      lup_job_desc desc = make_job(2, 13, 5, 96, 0, qm);
      submit(desc, null, job, JobAborted);
      doorbell();
      while (mem_cfg.read_bursts < 20) @(negedge clk);
      u_apb.write_ok(RegCtrl, 32'((1 << CtrlEnable) | (1 << CtrlAbort)));
      u_apb.read_ok(RegStatus, value);
      expect_true(!value[CtrlEnable], $sformatf("STATUS 0x%08x after ENABLE and ABORT", value));
      drain(1);
      wait_status(32'h3f, 32'(1 << StatusHalted), 2000, "ENABLE and ABORT in a job");
      reg_check(RegIrqStatus, 32'h0, '1, "IRQ_STATUS after an abort in a job");
    end
  endtask

  // Aborts while the completion entry of the first job is being written: with its AW held,
  // with its response held, and swept across the cycle its response returns. The entry keeps
  // its own status and the long second job is aborted.
  task automatic test_abort_cpl();
    int qm[MaxUsers] = '{8, 8, 8, 0, 0, 0, 0, 0};
    logic [31:0] value;
    logic slverr;
    int met = 0;

    mem_cfg.read_latency  = 40;
    mem_cfg.write_latency = 20;
    mem_cfg.drop_period   = 0;
    engine_init(0);
    u_apb.write_ok(RegIrqEnable, 32'h7);

    for (int phase = 0; phase < 7; phase++) begin
      lup_sb_job first;
      lup_sb_job second;
      lup_job_desc desc;
      longint unsigned entries = cpl_aw_count;
      longint unsigned access = 0;

      set_cpl_hold(1'b1);
      submit_small(500 + phase, first, 2, 1, 12);
      desc = make_job(3, 13, 5, 192, 0, qm);
      submit(desc, null, second, JobAborted);
      doorbell();
      while (cpl_aw_count == entries) @(negedge clk);

      if (phase < 2) begin
        if (phase == 1) begin
          mem_cfg.stall_write_resp = 1'b1;
          set_cpl_hold(1'b0);
          while (cpl_aw_waiting) @(negedge clk);
        end
        repeat (10) @(negedge clk);
        u_apb.write_ok(RegCtrl, 32'(1 << CtrlAbort));
        u_apb.read_ok(RegStatus, value);
        expect_true(value[2] && !value[CtrlEnable] && !value[StatusHalted], $sformatf(
                    "phase %0d: STATUS 0x%08x while the entry is held after an abort", phase, value
                    ));
        u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
        u_apb.read_ok(RegStatus, value);
        expect_true(!value[CtrlEnable], $sformatf(
                    "phase %0d: ENABLE taken while stopping, STATUS 0x%08x", phase, value));
        set_cpl_hold(1'b0);
        mem_cfg.stall_write_resp = 1'b0;
      end else begin
        // responses return one per cycle after the release, the entry's behind those ahead
        longint unsigned release_at;
        longint unsigned predicted;
        int ahead = -1;
        mem_cfg.stall_write_resp = 1'b1;
        set_cpl_hold(1'b0);
        while (cpl_aw_waiting) @(negedge clk);
        repeat (2 * mem_cfg.write_latency) @(negedge clk);
        foreach (aw_addrs[i]) if (ahead < 0 && in_cq_ring(aw_addrs[i])) ahead = i;
        expect_true(ahead >= 0, "the entry's AW is not outstanding");
        release_at = cycle + 6;
        predicted = release_at + 1 + longint'(ahead);
        access = longint'(longint'(predicted) + phase - 4);
        fork
          begin
            to_cycle(release_at);
            mem_cfg.stall_write_resp = 1'b0;
          end
          apb_at(access, 1'b1, RegCtrl, 32'(1 << CtrlAbort), value, slverr);
        join
        while (cpl_b_count < entries + 1) @(negedge clk);
        $display("%s: abort in cycle %0d, entry response in cycle %0d, predicted %0d, %0d ahead",
                 test_name, access, cpl_b_cycle, predicted, ahead);
        if (access == cpl_b_cycle) met++;
      end

      // both entries, then the halt of an abort
      take_completions(2);
      wait_status(32'h3f, 32'(1 << StatusHalted), 5000, "after the abort");
      reg_check(RegHaltCause, 32'd1, 32'hff, "HALT_CAUSE after the abort");
      reg_check(RegIrqStatus, 32'h0, '1, "IRQ_STATUS after the abort");
      u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
    end
    expect_true(met > 0, "no abort met the cycle of the entry's response");
  endtask

  // The first job's completion entry gets an error response. The second job completes
  // normally, takes the same ring index, and the engine halts.
  task automatic test_cpl_write_error();
    int qm[MaxUsers] = '{6, 4, 0, 0, 0, 0, 0, 0};
    lup_job_desc desc;
    lup_sb_job first;
    lup_sb_job second;
    logic [31:0] value;

    mem_cfg.read_latency = 40;
    engine_init(0);
    u_apb.write_ok(RegIrqEnable, 32'h7);
    mem_cfg.add_error_range(1'b1, CqBase, CplEntryBytes, RespSlverr, 1);
    submit_small(600, first);
    desc  = make_job(2, 3, 5, 96, 0, qm);
    submit_drawn(desc, 601, second);
    sb.lose_entry(first);
    doorbell();

    // while the second job runs, ENABLE clears and nothing of the failed entry shows
    while (cpl_b_errors == 0) @(negedge clk);
    do u_apb.read_ok(RegStatus, value); while (value[CtrlEnable] && cpl_b_count == 1);
    expect_true(cpl_b_count == 1, "the second entry was written before ENABLE cleared");
    expect_true(!value[CtrlEnable] && value[StatusBusy] && !value[StatusHalted], $sformatf(
                "STATUS 0x%08x after the entry error", value));
    reg_check(RegCqTail, 32'h0, '1, "CQ_TAIL after the entry error");
    reg_check(RegIrqStatus, 32'h0, '1, "IRQ_STATUS after the entry error");
    reg_check(RegLastStatus, 32'h0, '1, "LAST_STATUS after the entry error");
    reg_check(RegLastSequence, 32'h0, '1, "LAST_SEQUENCE after the entry error");
    reg_check(RegLastCookieLo, 32'h0, '1, "LAST_COOKIE_LO after the entry error");

    wait_status(32'h3f, 32'(1 << StatusHalted), 50000, "after the entry error");
    expect_true(cpl_b_count == 2 && cpl_b_errors == 1, $sformatf(
                "%0d entry writes, %0d errors", cpl_b_count, cpl_b_errors));
    reg_check(RegCqTail, 32'h1, '1, "CQ_TAIL after the halt");
    reg_check(RegIrqStatus, 32'((1 << IrqDone) | (1 << IrqHalt)), '1, "IRQ_STATUS after the halt");
    reg_check(RegHaltCause, 32'd3, 32'hff, "HALT_CAUSE after the entry error");
    reg_check(RegLastSequence, 32'h1, '1, "LAST_SEQUENCE after the halt");
    reg_check(RegLastStatus, 32'h8001_0000, '1, "LAST_STATUS after the halt");
    reg_check(RegLastCookieLo, second.desc.cookie[31:0], '1, "LAST_COOKIE_LO after the halt");
    take_completions(1);
    u_apb.write_ok(RegIrqStatus, 32'h7);

    // a restart writes the next entry after it
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
    submit_small(602, first);
    run_jobs(1, first, 2, 3);
  endtask

  // A descriptor fetch gets an error response while the other slot runs its job. That job
  // completes, the engine halts on the failing descriptor, and a restart fetches it again.
  task automatic test_desc_read_error();
    int qm[MaxUsers] = '{6, 4, 0, 0, 0, 0, 0, 0};
    lup_job_desc desc;
    lup_sb_job first;
    lup_sb_job second;
    logic [31:0] value;

    mem_cfg.read_latency = 40;
    engine_init(0);
    u_apb.write_ok(RegIrqEnable, 32'h7);
    mem_cfg.add_error_range(1'b0, SqBase + DescBytes, DescBytes, RespSlverr, 1);
    desc  = make_job(2, 3, 5, 96, 0, qm);
    submit_drawn(desc, 700, first);
    submit_small(701, second);
    doorbell();

    while (read_error_cycle == 0) @(negedge clk);
    u_apb.read_ok(RegStatus, value);
    expect_true(!value[CtrlEnable] && value[StatusBusy] && !value[StatusHalted], $sformatf(
                "STATUS 0x%08x after the descriptor error", value));
    expect_true(cpl_b_count == 0, "the first job completed before the descriptor error");
    wait_status(32'h3f, 32'(1 << StatusHalted), 50000, "after the descriptor error");
    reg_check(RegCqTail, 32'h1, '1, "CQ_TAIL after the descriptor error");
    reg_check(RegSqHead, 32'h1, '1, "SQ_HEAD after the descriptor error");
    reg_check(RegHaltCause, 32'd2, 32'hff, "HALT_CAUSE after the descriptor error");
    reg_check(RegIrqStatus, 32'((1 << IrqDone) | (1 << IrqHalt)), '1,
              "IRQ_STATUS after the descriptor error");
    take_completions(1);
    u_apb.write_ok(RegIrqStatus, 32'h7);
    expect_true(mem_cfg.read_errors_sent == 1, "no descriptor error was sent");

    u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
    drain(1);
    check_idle(second, 1, 2);
  endtask

  // the watchdog: expiry time, ENABLE and abort while hung, a limit of 0 and new limits
  task automatic test_wdog_limits();
    // above the 16-layer build's basepoint build, in which nothing restarts the count
    localparam int unsigned Limit = Users > 8 ? 1200 : 400;
    int qm[MaxUsers] = '{4, 2, 0, 0, 0, 0, 0, 0};
    lup_job_desc desc;
    lup_sb_job job;
    logic [31:0] value;
    longint unsigned beats;
    longint unsigned quiet_from;
    longint unsigned expired_at;

    mem_cfg.read_latency = 40;
    engine_init(Limit);
    u_apb.write_ok(RegIrqEnable, 32'h7);

    // a limit of 0 comes last, after a new limit written while the count runs
    for (int step = 0; step < 3; step++) begin
      int round = step == 0 ? 0 : 3 - step;
      desc = make_job(2, 2, 5, 48, 0, qm);
      watch_lo = desc.h_base;
      watch_hi = desc.h_base + 64'h10_0000;
      watch_ar_cycle = 0;
      if (round == 1) begin
        submit_drawn(desc, 800, job);
      end else begin
        submit(desc, null, job, JobTimeout);
      end

      // no read data after the descriptor, which takes two beats in the 16-layer build, so
      // nothing restarts the count
      beats = mem_cfg.read_beats;
      doorbell();
      while (mem_cfg.read_beats < beats + DescBytes / (RdDataWidth / 8)) @(negedge clk);
      mem_cfg.stall_read_data = 1'b1;
      quiet_from = last_r_cycle;
      repeat (Limit / 2) @(negedge clk);
      if (round == 1) u_apb.write_ok(RegWdogLimit, 32'h0);
      if (round == 2) u_apb.write_ok(RegWdogLimit, 32'(4 * Limit));

      if (round == 1) begin
        // disabled at once, and the new limit waits for the count to restart
        repeat (3 * Limit) @(negedge clk);
        expect_true(irq_rise_cycle <= quiet_from, $sformatf(
                    "watchdog set in cycle %0d with a limit of 0 since cycle %0d",
                    irq_rise_cycle - 1,
                    apb_done_cycle
                    ));
        u_apb.write_ok(RegWdogLimit, 32'(Limit));
        expired_at = apb_done_cycle;
        repeat (3 * Limit) @(negedge clk);
        u_apb.read_ok(RegStatus, value);
        expect_true(!value[StatusHung] && irq_rise_cycle <= quiet_from, $sformatf(
                    {
                      "STATUS 0x%08x: watchdog set in cycle %0d after WDOG_LIMIT went from 0 to",
                      " %0d in cycle %0d, with no R beat since cycle %0d"
                    },
                    value,
                    irq_rise_cycle - 1,
                    Limit,
                    expired_at,
                    quiet_from
                    ));
        mem_cfg.stall_read_data = 1'b0;
        take_completions(1);
        reg_check(RegIrqStatus, 32'h0, '1, "IRQ_STATUS after the job with a restored limit");
      end else begin
        while (irq_rise_cycle <= quiet_from && cycle < quiet_from + 10 * Limit) @(negedge clk);
        expired_at = irq_rise_cycle - 1;
        $display("%s: last R beat in cycle %0d, first H read in %0d, watchdog set in %0d",
                 test_name, quiet_from, watch_ar_cycle, expired_at);
        expect_true(
            irq && watch_ar_cycle != 0 && expired_at + 1 >= quiet_from + Limit &&
                    expired_at <= watch_ar_cycle + Limit + 6,
            $sformatf(
            "round %0d: watchdog set in cycle %0d, quiet since %0d, limit %0d",
            round,
            expired_at,
            quiet_from,
            Limit
            ));
        u_apb.read_ok(RegIrqStatus, value);
        expect_true(value == 32'(1 << IrqWdog), $sformatf("IRQ_STATUS 0x%08x when hung", value));

        // ENABLE is ignored while hung, and an abort does not change the first cause
        u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
        u_apb.read_ok(RegStatus, value);
        expect_true(value[StatusHung] && !value[CtrlEnable], $sformatf(
                    "STATUS 0x%08x after ENABLE while hung", value));
        if (round == 2) u_apb.write_ok(RegCtrl, 32'(1 << CtrlAbort));
        repeat (20) @(negedge clk);
        mem_cfg.stall_read_data = 1'b0;
        take_completions(1);
        wait_status(32'h3f, 32'(1 << StatusHalted), 5000, "after the timeout");
        reg_check(RegHaltCause, 32'd4, 32'hff, "HALT_CAUSE after the timeout");
        reg_check(RegIrqStatus, 32'((1 << IrqHalt) | (1 << IrqWdog)), '1,
                  "IRQ_STATUS after the timeout");
        u_apb.write_ok(RegIrqStatus, 32'h7);
        u_apb.write_ok(RegWdogLimit, 32'(Limit));
        u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
      end
    end
  endtask

  // number under which the monitor keeps the first H read of a job
  function automatic int job_key(lup_job_desc desc);
    return int'((desc.h_base - HRegion) / JobStride);
  endfunction

  // Back-to-back jobs that change stride (and mode in the FR2 build), with the writes
  // stalled in long bursts from the first H read of each next job, while the job before it
  // still writes its LLRs.
  task automatic test_stride_backpressure();
    int qm[4][MaxUsers] = '{
        '{8, 2, 4, 6, 0, 0, 0, 0},
        '{4, 6, 8, 0, 0, 0, 0, 0},
        '{2, 8, 0, 0, 0, 0, 0, 0},
        '{6, 4, 2, 8, 6, 0, 0, 0}
    };
    int users[4] = '{4, 3, 2, 5};
    int symbols[4] = '{3, 3, 2, 2};
    int stride[4] = '{5, 15, 5, 15};
    int nsc[4] = '{60, 48, 36, 72};
    lup_job_desc desc[4];
    lup_sb_job job;

    // the 16-layer build runs its own user counts, with every nibble of the patterns set
    if (Users > 8) begin
      users = '{16, 11, 9, 14};
      qm = '{
          '{8, 2, 4, 6, 8, 2, 4, 6},
          '{4, 6, 8, 2, 4, 6, 8, 2},
          '{2, 8, 6, 4, 2, 8, 6, 4},
          '{6, 4, 2, 8, 8, 6, 4, 2}
      };
    end
    mem_cfg.write_latency = 150;
    mem_cfg.drop_period   = 4;
    engine_init(0);
    for (int j = 0; j < 4; j++) begin
      desc[j] =
          make_job(users[j], symbols[j], stride[j], nsc[j], (j == 1 && !Fr1Build) ? 1 : 0, qm[j]);
      submit_drawn(desc[j], 900 + j, job);
    end
    doorbell();
    fork
      drain(4);
      for (int j = 1; j < 4; j++) begin
        int key = job_key(desc[j]);
        while (!first_h_read.exists(key)) @(negedge clk);
        for (int burst = 0; burst < 6; burst++) begin
          mem_cfg.stall_writes = 1'b1;
          repeat (300) @(negedge clk);
          mem_cfg.stall_writes = 1'b0;
          repeat (60) @(negedge clk);
        end
      end
    join
    for (int j = 1; j < 4; j++) begin
      int key = job_key(desc[j]);
      $display("%s: job %0d first H read in cycle %0d with %0d entries written", test_name, j,
               first_h_read[key], entries_at_h_read[key]);
      expect_true(entries_at_h_read[key] < longint'(j), $sformatf(
                  "job %0d was done before the H reads of job %0d began", j - 1, j));
    end
    check_idle(job, 3);
  endtask

  // read error on symbol 6 of the last group of a job, after the next job's first H read
  task automatic test_read_error_prefetch();
    int qm[MaxUsers] = '{6, 4, 0, 0, 0, 0, 0, 0};
    int users = 2;
    lup_job_desc first;
    lup_job_desc second;
    lup_plant plant;
    lup_sb_job job;
    int key;

    // every user slot in the 16-layer build
    if (Users > 8) begin
      users = int'(Users);
      qm = '{6, 4, 8, 2, 4, 6, 2, 8};
    end
    first = make_job(users, 13, 5, 72, 0, qm);
    second = make_job(users, 2, 15, 36, 0, qm);
    plant = draw(second, 1000);
    key = job_key(second);
    mem_cfg.add_error_range(1'b0, first.y_addr(6, 64), 8 * VectorBytes);
    plant.build(second, mem_cfg.mem);
    engine_init(0);
    submit(first, null, job, JobReadError);
    submit(second, plant, job);
    run_jobs(2, job, 1);
    $display("%s: next job's first H read in cycle %0d, error beat in %0d", test_name,
             first_h_read.exists(key) ? first_h_read[key] : 0, read_error_cycle);
    expect_true(read_error_cycle != 0 && first_h_read.exists(key
                ) && first_h_read[key] < read_error_cycle,
                "the error came before the next job's H read");
  endtask

  // beamspace input at full scale, so that the FFT saturates
  task automatic test_fft_full_scale();
    int qm[MaxUsers] = '{4, 6, 2, 8, 0, 0, 0, 0};
    lup_job_desc desc = make_job(4, 2, 5, 48, 1, qm);
    lup_plant plant = draw(desc, 1100);
    lup_sb_job job;
    plant.los = 1'b1;
    plant.level_db = 24.0;
    plant.snr_db = 20.0;
    plant.est_snr_db = 20.0;
    plant.build(desc, mem_cfg.mem);
    engine_init(0);
    submit(desc, plant, job);
    $display("%s: plant saturations %0d, model FFT saturations %0d of %0d", test_name,
             plant.saturations, job.result.fft_saturations, job.result.saturations);
    expect_true(job.result.fft_saturations > 0, "the input does not saturate the FFT");
    run_jobs(1, job, 0);
  endtask

  // LLR regions of two jobs overlap; every other byte is exact
  task automatic test_llr_overlap_jobs();
    int qm[MaxUsers] = '{4, 6, 0, 0, 0, 0, 0, 0};
    lup_job_desc first = make_job(2, 2, 5, 36, 0, qm);
    lup_job_desc second = make_job(2, 2, 15, 36, 0, qm);
    lup_plant plant;
    lup_sb_job first_job;
    lup_sb_job second_job;
    longint unsigned overlap_lo;
    longint unsigned overlap_len;

    second.llr_base[0] = first.llr_base[1] + first.llr_bytes(1) / 2 + 3;
    overlap_lo = second.llr_base[0];
    overlap_len = first.llr_base[1] + first.llr_bytes(1) - overlap_lo;
    plant = draw(first, 1200);
    plant.build(first, mem_cfg.mem);
    engine_init(0);
    submit(first, plant, first_job);
    submit_drawn(second, 1201, second_job);
    first_job.free_bytes(overlap_lo, overlap_len);
    second_job.free_bytes(overlap_lo, overlap_len);
    run_jobs(2, second_job, 1);
  endtask

  // descriptor checks at their limits; a nonzero reserved byte (check 0x0C) shows that every
  // earlier check passed
  task automatic test_desc_bounds();
    localparam longint unsigned Top = 64'h1 << AddrWidth;
    int qm[MaxUsers] = '{2, 4, 0, 0, 0, 0, 0, 0};
    int qm8[MaxUsers] = '{2, 4, 6, 8, 8, 6, 4, 2};
    lup_job_desc desc;
    lup_sb_job job;
    int cases = 0;
    engine_init(0);

    for (int i = 0; i < 31; i++) begin
      int code = 0;
      longint unsigned reserved = ReservedByte;
      bit poke = 1'b0;
      desc = make_job(2, 1, 5, 24, 0, qm);
      case (i)
        0: begin  // several failures: the smallest code
          desc.stride = 10;
          desc.mode = 2;
          poke = 1'b1;
          code = int'(DescStride);
        end
        1: begin
          desc.users = 9;
          desc.symbols = 0;
          code = int'(DescUsers);
        end
        2: begin
          desc.symbols = 0;
          desc.nsc = 30;
          code = int'(DescSymbols);
        end
        3: begin
          desc.nsc = 3312;
          code = int'(DescNsc);
        end
        4: begin
          desc.nsc = 0;
          code = int'(DescNsc);
        end
        5: begin
          desc.nsc = 3300;
          poke = 1'b1;
        end
        6: begin
          desc = make_job(8, 13, 5, 24, 0, qm8);
          poke = 1'b1;
        end
        7: begin
          desc.qm[5] = 2;
          code = int'(DescQm);
        end
        8: begin
          desc.qm[0] = 0;
          code = int'(DescQm);
        end
        9: begin
          desc.qm[1] = 10;
          code = int'(DescQm);
        end
        10: begin
          desc.qm[1] = 3;
          code = int'(DescQm);
        end
        11: begin  // the estimates end on the last byte below 2^48
          desc.h_base = Top - longint'(desc.basepoints() * desc.users * VectorBytes);
          poke = 1'b1;
        end
        12: begin
          desc.h_base = Top - longint'(desc.basepoints() * desc.users * VectorBytes) + 128;
          code = int'(DescHBase);
        end
        13: begin
          desc.h_base = 64'h8000_0000_0000_0000;
          code = int'(DescHBase);
        end
        14: begin
          desc.y_base = Top - longint'(desc.nsc * VectorBytes);
          poke = 1'b1;
        end
        15: begin
          desc.y_base = Top - longint'(desc.nsc * VectorBytes) + 128;
          code = int'(DescYBase);
        end
        16: begin
          desc.symbols = 2;
          desc.y_pitch = longint'(desc.nsc * VectorBytes);
          desc.y_base = Top - 2 * desc.y_pitch;
          poke = 1'b1;
        end
        17: begin
          desc.symbols = 2;
          desc.y_pitch = longint'(desc.nsc * VectorBytes) + 128;
          desc.y_base = Top - 2 * longint'(desc.nsc * VectorBytes);
          code = int'(DescYPitch);
        end
        18: begin  // LLR buffers need no alignment
          desc.llr_base[1] = Top - desc.llr_bytes(1);
          poke = 1'b1;
        end
        19: begin
          desc.llr_base[1] = Top - desc.llr_bytes(1) + 1;
          code = int'(DescLlrBase);
        end
        20: begin  // inactive users are not checked
          desc.llr_base[5] = 64'hffff_ffff_ffff_ffff;
          desc.llr_base[6] = desc.llr_base[0];
          poke = 1'b1;
        end
        21: begin
          desc.llr_base[1] = desc.llr_base[0] + desc.llr_bytes(0);
          poke = 1'b1;
        end
        22: begin
          desc.llr_base[1] = desc.llr_base[0] + desc.llr_bytes(0) - 1;
          code = int'(DescLlrOverlap);
        end
        23: begin
          desc.llr_base[1] = desc.llr_base[0] - desc.llr_bytes(1) + 1;
          code = int'(DescLlrOverlap);
        end
        24: begin  // interference vectors up to the build's user count
          desc.interferers = int'(Users) - desc.users;
          poke = 1'b1;
        end
        25: begin
          poke = 1'b1;
          reserved = 64'h07;
        end
        26: begin
          poke = 1'b1;
          reserved = 64'h34;
        end
        27: begin
          poke = 1'b1;
          reserved = (Users > 8) ? 64'hff : 64'h37;
        end
        28: begin
          desc.mode = 1;
          poke = !Fr1Build;
          code = Fr1Build ? int'(DescMode) : 0;
        end
        29: begin
          desc.stride = 15;
          poke = 1'b1;
        end
        30: begin
          desc.stride = 0;
          code = int'(DescStride);
        end
        default: ;
      endcase
      if (poke && code == 0) code = int'(DescReserved);
      if (poke) submit_reserved(desc, job, JobDescError, code, reserved);
      else submit(desc, null, job, JobDescError, code);
      cases++;
    end
    desc  = make_job(2, 1, 5, 24, 0, qm);
    submit_drawn(desc, 1300, job);
    run_jobs(cases + 1, job, cases);
  endtask

  // An LLR write gets an error response. The job still writes every byte of its buffers,
  // which hold the model's LLRs apart from the failed burst, and the next job is exact.
  task automatic test_write_error_all();
    int qm[MaxUsers] = '{6, 2, 0, 0, 0, 0, 0, 0};
    lup_job_desc first = make_job(2, 2, 5, 36, 0, qm);
    lup_job_desc second = make_job(2, 2, 15, 36, 0, qm);
    lup_plant plant = draw(first, 1400);
    lup_sb_job job;
    longint unsigned error_at = first.llr_base[1] + 40;
    plant.build(first, mem_cfg.mem);
    mem_cfg.add_error_range(1'b1, error_at, 8);
    engine_init(0);
    submit(first, plant, job, JobWriteError, 0, 1'b1);

    // a burst carries at most 5 beats of 32 bytes, so the lost bytes lie within 160 of the range
    job.free_bytes(error_at - 160, 8 + 320);
    submit_drawn(second, 1401, job);
    run_jobs(2, job, 1);
    expect_true(mem_cfg.write_errors_sent > 0, "no write error was sent");
  endtask

  // Back-to-back jobs with an error response to one LLR chunk each: the first chunk of a job,
  // a middle one, the last one, and the first one again in the other slot while the job with
  // the last-chunk error still waits for its entry. Write responses are held from that last
  // chunk's AW until the next job's failing AW is accepted, so that both slots hold an error
  // at once whatever the write DMA's timing. Every failed burst must be the chosen chunk at
  // its place in the job's AW order, an error job must complete with 0x03 and the model's
  // LLRs and statistics outside the failed chunk, and the jobs between them must be exact.
  localparam int WriteErrorJobs = 7;
  localparam int HeldJob = 3;
  localparam int NoError = -1;
  localparam int FirstChunk = 0;
  localparam int MiddleChunk = 1;
  localparam int LastChunk = 2;

  task automatic test_write_error_bursts();
    int qm[MaxUsers] = '{4, 6, 0, 0, 0, 0, 0, 0};
    int kinds[WriteErrorJobs] = '{
        FirstChunk, NoError, MiddleChunk, LastChunk, FirstChunk, NoError, NoError
    };
    string kind_names[3] = '{"first", "middle", "last"};
    lup_job_desc desc[WriteErrorJobs];
    longint unsigned chunk_lo[WriteErrorJobs];
    longint unsigned chunk_len[WriteErrorJobs];
    int keys[WriteErrorJobs];
    lup_sb_job job;

    // AWs of the test and what the responses showed
    longint unsigned aw_lo[$];
    longint unsigned aw_hi[$];
    int aw_job[$];
    int aw_place[$];
    int llr_aws[WriteErrorJobs];
    int errors[WriteErrorJobs];
    int error_place[WriteErrorJobs];
    longint unsigned error_lo[WriteErrorJobs];
    longint unsigned error_hi[WriteErrorJobs];
    bit error_in_both_slots[WriteErrorJobs];
    int error_jobs = 0;
    int entries = 0;
    longint unsigned errors_before;
    longint unsigned hold_cycle = 0;
    longint unsigned release_cycle = 0;

    mem_cfg.write_latency = 80;
    engine_init(0);
    errors_before = mem_cfg.write_errors_sent;
    foreach (desc[j]) begin
      lup_plant plant;
      int u;
      int s;
      int g;
      if (kinds[j] == NoError) desc[j] = make_job(2, 1, 5, 12, 0, qm);
      else desc[j] = make_job(2, 2, 5, 24, 0, qm);
      keys[j] = int'((desc[j].llr_base[0] - LlrRegion) / JobStride);
      llr_aws[j] = 0;
      errors[j] = 0;
      error_place[j] = -1;
      error_in_both_slots[j] = 1'b0;
      plant = draw(desc[j], 7100 + j);
      plant.build(desc[j], mem_cfg.mem);
      if (kinds[j] == NoError) begin
        submit(desc[j], plant, job);
        continue;
      end

      // group, symbol and user of the chunk that fails
      u = kinds[j] == FirstChunk ? 0 : desc[j].users - 1;
      s = kinds[j] == FirstChunk ? 0 : desc[j].symbols - 1;
      g = kinds[j] == LastChunk ? desc[j].groups() - 1 : 0;
      chunk_lo[j] = desc[j].llr_addr(u, s, int'(lup_dv_pkg::Lanes) * g, 0);
      chunk_len[j] = longint'(desc[j].group_lanes(g) * desc[j].qm[u]);
      mem_cfg.add_error_range(1'b1, chunk_lo[j], 1, RespSlverr, 1);
      submit(desc[j], plant, job, JobWriteError, 0, 1'b1);
      job.free_bytes(chunk_lo[j], chunk_len[j]);
      error_jobs++;
    end
    doorbell();

    fork
      drain(WriteErrorJobs);
      while (entries < WriteErrorJobs) begin
        @(negedge clk);
        if (wr_req.aw_valid && wr_rsp.aw_ready) begin
          longint unsigned lo = longint'(wr_req.aw.addr);
          int owner = -1;
          foreach (keys[j])
            if (lo >= LlrRegion && (lo - LlrRegion) / JobStride == keys[j]) owner = j;
          aw_lo.push_back(lo);
          aw_hi.push_back(lo + (longint'(wr_req.aw.len) + 1) * longint'(WrDataWidth / 8));
          aw_job.push_back(owner);
          aw_place.push_back(owner >= 0 ? llr_aws[owner] : -1);
          if (owner >= 0) llr_aws[owner]++;
          if (owner == HeldJob && lo <= chunk_lo[owner] && chunk_lo[owner] < aw_hi[$] &&
              hold_cycle == 0) begin
            mem_cfg.stall_write_resp = 1'b1;
            hold_cycle = cycle;
          end else if (owner == HeldJob + 1 && lo <= chunk_lo[owner] &&
                       chunk_lo[owner] < aw_hi[$] && release_cycle == 0) begin
            mem_cfg.stall_write_resp = 1'b0;
            release_cycle = cycle;
          end
        end

        // The hold ends after 4,000 cycles at the latest, so a write DMA that waits for the
        // responses fails the case below instead of the watchdog.
        if (mem_cfg.stall_write_resp && cycle > hold_cycle + 4000) begin
          mem_cfg.stall_write_resp = 1'b0;
          release_cycle = cycle;
        end

        if (wr_rsp.b_valid && wr_req.b_ready && aw_lo.size() > 0) begin
          longint unsigned lo = aw_lo.pop_front();
          longint unsigned hi = aw_hi.pop_front();
          int owner = aw_job.pop_front();
          int place = aw_place.pop_front();
          if (in_cq_ring(lo)) entries++;
          if (wr_rsp.b.resp[1] && owner >= 0) begin
            errors[owner]++;
            error_place[owner] = place;
            error_lo[owner] = lo;
            error_hi[owner] = hi;
            foreach (keys[j])
              if (j != owner && errors[j] > 0 && entries <= j) error_in_both_slots[owner] = 1'b1;
          end
        end
      end
    join
    check_idle(job, WriteErrorJobs - 1);
    $display("%s: write responses held from cycle %0d to %0d", test_name, hold_cycle,
             release_cycle);

    foreach (desc[j]) begin
      string what = kinds[j] == NoError ? "no" : kind_names[kinds[j]];
      bit placed;
      $display("%s: job %0d, %s chunk error, %0d LLR AWs, %0d error responses, failed AW %0d",
               test_name, j, what, llr_aws[j], errors[j], error_place[j]);
      if (kinds[j] == NoError) begin
        expect_true(errors[j] == 0, $sformatf("job %0d: %0d error responses", j, errors[j]));
        continue;
      end
      expect_true(errors[j] == 1, $sformatf("job %0d: %0d error responses", j, errors[j]));
      if (errors[j] == 0) continue;
      expect_true(error_lo[j] <= chunk_lo[j] && chunk_lo[j] + chunk_len[j] <= error_hi[j],
                  $sformatf("job %0d: failed AW 0x%012x to 0x%012x holds no chunk at 0x%012x", j,
                            error_lo[j], error_hi[j], chunk_lo[j]));
      case (kinds[j])
        FirstChunk: placed = error_place[j] == 0;
        LastChunk: placed = error_place[j] == llr_aws[j] - 1;
        default: placed = error_place[j] > 0 && error_place[j] < llr_aws[j] - 1;
      endcase
      expect_true(placed, $sformatf("job %0d: the failed AW is number %0d of %0d, not the %s",
                                    j, error_place[j], llr_aws[j], what));
    end
    expect_true(error_in_both_slots[HeldJob + 1], $sformatf(
                "job %0d got its error response with no error held in the other slot",
                HeldJob + 1));
    expect_true(mem_cfg.write_errors_sent - errors_before == longint'(error_jobs), $sformatf(
                "%0d write errors sent for %0d jobs with an error",
                mem_cfg.write_errors_sent - errors_before, error_jobs));
  endtask

  // register rules while jobs run: decoding, read-only and strobed writes, locked registers
  // while busy, ENABLE cleared in flight, and the last-job registers read around completions
  task automatic test_regs_running();
    int qm[MaxUsers] = '{4, 6, 0, 0, 0, 0, 0, 0};
    logic [31:0] value;
    logic [31:0] snapshot[int];
    logic slverr;
    lup_sb_job job;
    lup_sb_job jobs[$];
    int fetched;
    int taken;
    int consistent = 0;
    logic [ApbAddrWidth-1:0] all_regs[$] = '{RegId, RegBuild};
    logic [ApbAddrWidth-1:0] read_only[$] = '{
        RegId,
        RegBuild,
        RegStatus,
        RegHaltCause,
        RegLastStatus,
        RegLastSaturations,
        RegLastFloors,
        RegLastGated,
        RegLastSequence,
        RegLastCookieLo,
        RegLastCookieHi
    };
    logic [ApbAddrWidth-1:0] unmapped[$] = '{12'h05c, 12'h100, 12'h414, 12'hffc};

    foreach (ZeroAtReset[i]) all_regs.push_back(ZeroAtReset[i]);
    mem_cfg.read_latency = 60;
    engine_init(0);

    // the two low address bits and PPROT are ignored, and nothing aliases past the map
    u_apb.prot = 3'b111;
    u_apb.write(RegIrqEnable | 12'h2, 32'h5, slverr);
    expect_true(!slverr, "PSLVERR on IRQ_ENABLE with address bits 1:0 set");
    reg_check(RegIrqEnable, 32'h5, '1, "IRQ_ENABLE written with address bits 1:0 set");
    reg_check(RegId | 12'h3, IdValue, '1, "ID read with address bits 1:0 set");
    u_apb.prot = 3'b000;
    u_apb.write_ok(RegIrqEnable, 32'(1 << IrqDone));

    // one finished job, so that the last-job registers and DONE hold values
    submit_small(1500, job, 2, 1, 24);
    doorbell();
    while (!irq) @(negedge clk);
    foreach (all_regs[i]) begin
      u_apb.read_ok(all_regs[i], value);
      snapshot[int'(all_regs[i])] = value;
    end
    foreach (unmapped[i]) begin
      u_apb.write(unmapped[i], 32'hffff_ffff, slverr);
      expect_true(slverr, $sformatf("write of 0x%03x completed without PSLVERR", unmapped[i]));
      u_apb.read(unmapped[i], value, slverr);
      expect_true(slverr && value == 0, $sformatf(
                  "read of 0x%03x: PSLVERR %b data 0x%08x", unmapped[i], slverr, value));
    end
    foreach (read_only[i]) begin
      u_apb.write(read_only[i], 32'hffff_ffff, slverr);
      expect_true(!slverr, $sformatf("PSLVERR on a write of read-only 0x%03x", read_only[i]));
    end
    foreach (all_regs[i])
      reg_check(all_regs[i], snapshot[int'(all_regs[i])], '1, $sformatf(
                "register 0x%03x after writes to read-only and unmapped addresses", all_regs[i]));

    // strobes of the write-1 and enable bits, all in byte 0
    u_apb.write(RegIrqStatus, 32'h7, slverr, 4'b1110);
    reg_check(RegIrqStatus, 32'(1 << IrqDone), '1, "IRQ_STATUS after W1C without strobe");
    u_apb.write(RegIrqStatus, 32'h7, slverr, 4'b0001);
    reg_check(RegIrqStatus, 32'h0, '1, "IRQ_STATUS after W1C with strobe");
    u_apb.write(RegCtrl, 32'h0, slverr, 4'b1110);
    reg_check(RegCtrl, 32'(1 << CtrlEnable), '1, "CTRL after a write without strobe");
    take_completions(1);

    // five jobs rung in two doorbells; ENABLE is cleared once the second has started
    for (int j = 0; j < 5; j++) begin
      lup_job_desc desc = make_job(2, 3, j % 2 == 0 ? 5 : 15, 48, 0, qm);
      submit_drawn(desc, 1510 + j, job);
      jobs.push_back(job);
      if (j == 1) doorbell();
    end
    while (desc_ar_count < 2) @(negedge clk);
    doorbell();
    while (desc_ar_count < 3) @(negedge clk);
    u_apb.write_ok(RegCtrl, 32'h0);

    // locked and repositioning registers ignore writes while busy
    u_apb.read_ok(RegStatus, value);
    expect_true(value[StatusBusy] && !value[CtrlEnable], $sformatf(
                "STATUS 0x%08x, not busy for the lock checks", value));
    u_apb.write_ok(RegSqBaseLo, 32'h1234_5680);
    u_apb.write_ok(RegSqBaseHi, 32'h0000_0077);
    u_apb.write_ok(RegCqBaseLo, 32'h1234_5660);
    u_apb.write_ok(RegCqBaseHi, 32'h0000_0077);
    u_apb.write_ok(RegSqHead, 32'h30);
    u_apb.write_ok(RegCqTail, 32'h30);
    reg_check(RegSqBaseLo, SqBase[31:0], '1, "SQ_BASE_LO written while busy");
    reg_check(RegSqBaseHi, {16'h0, SqBase[47:32]}, '1, "SQ_BASE_HI written while busy");
    reg_check(RegCqBaseLo, CqBase[31:0], '1, "CQ_BASE_LO written while busy");
    reg_check(RegCqBaseHi, {16'h0, CqBase[47:32]}, '1, "CQ_BASE_HI written while busy");
    u_apb.read_ok(RegSqHead, value);
    expect_true(value != 32'h30, "SQ_HEAD written while busy");
    u_apb.read_ok(RegCqTail, value);
    expect_true(value != 32'h30, "CQ_TAIL written while busy");

    // the started jobs finish, nothing more is fetched, and the engine does not halt
    wait_status(32'(1 << StatusBusy), 32'h0, 100000, "jobs in flight after ENABLE cleared");
    fetched = int'(desc_ar_count);
    repeat (2000) @(negedge clk);
    expect_true(int'(desc_ar_count) == fetched && fetched < 6, $sformatf(
                "%0d descriptors fetched, %0d after the engine went idle",
                fetched,
                int'(desc_ar_count) - fetched
                ));
    reg_check(RegSqHead, 32'(fetched), '1, "SQ_HEAD after ENABLE cleared");
    reg_check(RegCqTail, 32'(fetched), '1, "CQ_TAIL after ENABLE cleared");
    reg_check(RegStatus, 32'h0, 32'h33f, "STATUS after ENABLE cleared");
    reg_check(RegHaltCause, 32'h0, 32'hff, "HALT_CAUSE after ENABLE cleared");

    // the rest, with the last-job registers read between two reads of LAST_SEQUENCE
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
    while (sb.pending.size() > 0) begin
      logic [31:0] first_sequence;
      logic [31:0] status;
      logic [31:0] cookie;
      logic [31:0] second_sequence;
      u_apb.read_ok(RegLastSequence, first_sequence);
      u_apb.read_ok(RegLastStatus, status);
      u_apb.read_ok(RegLastCookieLo, cookie);
      u_apb.read_ok(RegLastSequence, second_sequence);
      if (first_sequence == second_sequence && status[31] && first_sequence >= 1 &&
          first_sequence <= 5) begin
        int index;
        lup_sb_job seen;
        index = int'(first_sequence) - 1;
        seen = jobs[index];
        consistent++;
        expect_true(
            cookie == seen.desc.cookie[31:0] && int'(status[23:16]) == seen.ring_index, $sformatf(
            "sequence %0d: cookie 0x%08x, LAST_STATUS 0x%08x", first_sequence, cookie, status));
      end
      take_entries(int'(RingSize), taken);
      u_apb.write_ok(RegIrqStatus, 32'(1 << IrqDone));
    end
    expect_true(consistent > 0, "no consistent read of the last-job registers");
    check_idle(job, 5);
  endtask

  // The ring bases and then CTRL.ENABLE in back-to-back APB writes, with a descriptor waiting:
  // the first descriptor read must use the new SQ_BASE and the completion entry the new
  // CQ_BASE. The old bases differ from the new ones in both halves. A second round after an
  // idle abort writes CQ_BASE last.
  task automatic test_ring_base_enable();
    int qm[MaxUsers] = '{4, 2, 0, 0, 0, 0, 0, 0};
    longint unsigned old_sq = 64'h0000_7a5a_0003_0000;
    longint unsigned old_cq = 64'h0000_65a5_0004_0000;
    longint unsigned sq_bases[2] = '{SqBase, 64'h0000_0042_0008_0000};
    longint unsigned cq_bases[2] = '{CqBase, 64'h0000_0043_0009_0000};
    lup_sb_job job;
    logic [31:0] value;

    reg_check(RegStatus, 32'h0, '1, "STATUS after reset");
    u_apb.write_ok(RegSqBaseLo, old_sq[31:0]);
    u_apb.write_ok(RegSqBaseHi, {16'h0, old_sq[47:32]});
    u_apb.write_ok(RegCqBaseLo, old_cq[31:0]);
    u_apb.write_ok(RegCqBaseHi, {16'h0, old_cq[47:32]});
    u_apb.write_ok(RegIrqEnable, 32'(1 << IrqDone));
    sq_tail = 0;
    cq_head = 0;

    for (int round = 0; round < 2; round++) begin
      lup_job_desc desc = make_job(2, 2, 5, 24, 0, qm);
      lup_plant plant = draw(desc, 1500 + round);
      logic [ApbAddrWidth-1:0] addrs[$];
      logic [31:0] values[$];
      longint unsigned first_read;
      plant.build(desc, mem_cfg.mem);
      desc.write_to(mem_cfg.mem, sq_bases[round] + longint'(sq_tail) * DescBytes);
      sb.cq_base = cq_bases[round];
      job = sb.expect_job(desc, sq_tail, JobOk);
      sb.attach_bits(job, plant);
      sq_tail++;
      u_apb.write_ok(RegSqTail, 32'(sq_tail));

      if (round == 0) begin
        addrs = '{RegCqBaseLo, RegCqBaseHi, RegSqBaseLo, RegSqBaseHi, RegCtrl};
        values = '{cq_bases[0][31:0], {16'h0, cq_bases[0][47:32]}, sq_bases[0][31:0],
                   {16'h0, sq_bases[0][47:32]}, 32'(1 << CtrlEnable)};
      end else begin
        addrs = '{RegSqBaseLo, RegSqBaseHi, RegCqBaseLo, RegCqBaseHi, RegCtrl};
        values = '{sq_bases[1][31:0], {16'h0, sq_bases[1][47:32]}, cq_bases[1][31:0],
                   {16'h0, cq_bases[1][47:32]}, 32'(1 << CtrlEnable)};
      end
      u_apb.write_train_ok(addrs, values);
      doorbell_cycle = cycle;

      // the first read after the enable
      while (!(rd_req.ar_valid === 1'b1)) @(negedge clk);
      first_read = longint'(rd_req.ar.addr);
      $display("%s: round %0d, first read at 0x%012x in cycle %0d, %0d cycles after the enable",
               test_name, round, first_read, cycle, cycle - doorbell_cycle);
      expect_true(first_read == sq_bases[round] + longint'(sq_tail - 1) * DescBytes, $sformatf(
                  "round %0d: first read at 0x%012x, the descriptor is at 0x%012x", round,
                  first_read, sq_bases[round] + longint'(sq_tail - 1) * DescBytes));
      drain(1);
      check_idle(job, round, round);

      // halted and idle, so that the bases can be written again
      if (round == 0) begin
        u_apb.write_ok(RegCtrl, 32'(1 << CtrlAbort));
        u_apb.read_ok(RegStatus, value);
        expect_true(!value[CtrlEnable] && value[StatusHalted], $sformatf(
                    "STATUS 0x%08x after an idle abort", value));
      end
    end
  endtask

