  // register corners

  // last R beat of every descriptor fetch, from the AR order
  longint unsigned desc_r_cycle;
  longint unsigned desc_r_count;
  longint unsigned error_beats;
  bit read_in_sq[$];

  initial begin
    desc_r_cycle = 0;
    desc_r_count = 0;
    error_beats = 0;
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      read_in_sq.delete();
    end else begin
      if (rd_req.ar_valid && rd_rsp.ar_ready)
        read_in_sq.push_back(in_sq_ring(longint'(rd_req.ar.addr)));
      if (rd_rsp.r_valid && rd_req.r_ready && rd_rsp.r.resp[1]) error_beats++;
      if (rd_rsp.r_valid && rd_req.r_ready && rd_rsp.r.last && read_in_sq.size() > 0) begin
        if (read_in_sq.pop_front()) begin
          desc_r_cycle = cycle;
          desc_r_count++;
        end
      end
    end
  end

  // SQ_HEAD moves this many cycles after the last beat of a descriptor
  localparam longint unsigned CheckDelay = Users > 8 ? 132 : 40;
  localparam int unsigned StatusStopping = 2;
  localparam logic [31:0] SqBaseLoMask = Users > 8 ? 32'hffff_ff00 : 32'hffff_ff80;

  // helpers

  // Reads addr count times back to back, the first with its access phase in cycle access.
  // Read i is set up in cycle access - 1 + 2i.
  task automatic read_train(input logic [ApbAddrWidth-1:0] addr, input int count,
                            input longint unsigned access, output logic [31:0] rdata[$]);
    logic [ApbAddrWidth-1:0] addrs[$];
    bit writes[$];
    logic [31:0] values[$];
    logic slverr[$];
    for (int i = 0; i < count; i++) begin
      addrs.push_back(addr);
      writes.push_back(1'b0);
      values.push_back(32'h0);
    end
    to_cycle(access - 2);
    u_apb.train(addrs, writes, values, rdata, slverr);
    foreach (slverr[i]) expect_true(!slverr[i], $sformatf("PSLVERR on a read of 0x%03x", addr));
  endtask

  // a write with its access phase in cycle access, and irq in the two cycles after it
  task automatic write_irq_at(input longint unsigned access, input logic [ApbAddrWidth-1:0] addr,
                              input logic [31:0] data, output bit irq_next,
                              output bit irq_after);
    logic [31:0] unused;
    logic slverr;
    apb_at(access, 1'b1, addr, data, unused, slverr);
    expect_true(!slverr, $sformatf("PSLVERR on a write of 0x%03x", addr));
    to_cycle(access + 1);
    irq_next = irq === 1'b1;
    to_cycle(access + 2);
    irq_after = irq === 1'b1;
  endtask

  // Places both rings at index with the engine disabled and idle, then enables it again.
  task automatic place_rings(input int index);
    u_apb.write_ok(RegCtrl, 32'h0);
    wait_status(32'(1 << StatusBusy), 32'h0, 100000, "before the rings are placed");
    u_apb.write_ok(RegSqHead, 32'(index));
    u_apb.write_ok(RegSqTail, 32'(index));
    u_apb.write_ok(RegCqTail, 32'(index));
    u_apb.write_ok(RegCqHead, 32'(index));
    reg_check(RegSqHead, 32'(index), '1, "SQ_HEAD placed");
    reg_check(RegCqTail, 32'(index), '1, "CQ_TAIL placed");
    sq_tail = index;
    cq_head = index;
    sb.cq_first = index - sb.jobs_submitted;
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
  endtask

  function automatic logic [31:0] strobe_bytes(logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  // Every strobe pattern with two data patterns. A register that takes the write keeps the
  // strobed bytes of its field bits, and any other register keeps its value.
  task automatic strobe_sweep(input logic [ApbAddrWidth-1:0] addr, input logic [31:0] bits,
                              input bit takes, input string name);
    logic [31:0] patterns[2] = '{32'h5a3c_9617, 32'ha5c3_69e8};
    logic [31:0] expected;
    logic [31:0] value;
    logic slverr;
    u_apb.read_ok(addr, expected);
    for (int strobe = 0; strobe < 16; strobe++) begin
      logic [31:0] data;
      logic [31:0] written;
      data = patterns[strobe % 2];
      written = strobe_bytes(4'(strobe)) & bits;
      u_apb.write(addr, data, slverr, 4'(strobe));
      expect_true(!slverr, $sformatf("PSLVERR on a write of %s with strobes %04b", name,
                                     4'(strobe)));
      if (takes) expected = (expected & ~written) | (data & written);
      reg_check(addr, expected, '1, $sformatf("%s after 0x%08x with strobes %04b", name, data,
                                              4'(strobe)));
    end
    u_apb.write_ok(addr, 32'hffff_ffff);
    if (takes) expected = bits;
    reg_check(addr, expected, '1, $sformatf("%s after all ones", name));
    u_apb.write_ok(addr, 32'h0);
    if (takes) expected = 32'h0;
    reg_check(addr, expected, '1, $sformatf("%s after zero", name));
  endtask

  // tests

  // Byte strobes and reserved bits of every writable register, the locks while enabled and
  // their freed on a halt, CTRL's reserved bits, and every word address past the map
  task automatic test_regs_fields();
    logic [ApbAddrWidth-1:0] writable[$] = '{
        RegIrqEnable,
        RegWdogLimit,
        RegSqBaseLo,
        RegSqBaseHi,
        RegSqTail,
        RegSqHead,
        RegCqBaseLo,
        RegCqBaseHi,
        RegCqHead,
        RegCqTail
    };
    logic [31:0] field_bits[$] = '{
        32'h7,
        32'hffff_ffff,
        SqBaseLoMask,
        32'hffff,
        32'h3f,
        32'h3f,
        32'hffff_ffe0,
        32'hffff,
        32'h3f,
        32'h3f
    };
    logic [ApbAddrWidth-1:0] locked[$] = '{
        RegSqBaseLo, RegSqBaseHi, RegCqBaseLo, RegCqBaseHi, RegSqHead, RegCqTail
    };
    logic [31:0] locked_bits[$] = '{
        SqBaseLoMask, 32'hffff, 32'hffff_ffe0, 32'hffff, 32'h3f, 32'h3f
    };
    logic [31:0] held[$] = '{
        32'h0001_2300, 32'h0000_0045, 32'h0006_7820, 32'h0000_0009, 32'h0, 32'h0
    };
    logic [31:0] value;
    logic slverr;
    int holes = 0;
    int tails[4] = '{0, 1, 62, 63};
    int qm[MaxUsers] = '{4, 2, 0, 0, 0, 0, 0, 0};
    lup_job_desc desc;
    lup_sb_job job;

    // disabled and idle, every register takes its writes
    reg_check(RegStatus, 32'h0, '1, "STATUS after reset");

    // CQ_FULL for every head around tails at both ends of the ring
    foreach (tails[t]) begin
      u_apb.write_ok(RegCqTail, 32'(tails[t]));
      for (int head = 0; head < int'(RingSize); head++) begin
        bit full = ((tails[t] + 1) % int'(RingSize)) == head;
        u_apb.write_ok(RegCqHead, 32'(head));
        u_apb.read_ok(RegStatus, value);
        if (value != 32'(full) << StatusCqFull)
          expect_true(1'b0, $sformatf("STATUS 0x%08x with CQ_TAIL %0d and CQ_HEAD %0d", value,
                                      tails[t], head));
        checks++;
      end
    end
    u_apb.write_ok(RegCqTail, 32'h0);
    u_apb.write_ok(RegCqHead, 32'h0);
    foreach (writable[i])
      strobe_sweep(writable[i], field_bits[i], 1'b1, $sformatf("register 0x%03x", writable[i]));
    expect_true(!irq, "irq high with IRQ_STATUS clear");

    // enabled with an empty ring, the bases and the ring positions are locked
    foreach (locked[i]) u_apb.write_ok(locked[i], held[i]);
    u_apb.write_ok(RegSqTail, 32'h0);
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
    reg_check(RegStatus, 32'(1 << CtrlEnable), '1, "STATUS enabled with an empty ring");
    foreach (locked[i])
      reg_check(locked[i], held[i], '1, $sformatf("register 0x%03x before the lock", locked[i]));
    foreach (locked[i])
      strobe_sweep(locked[i], locked_bits[i], 1'b0, $sformatf("locked register 0x%03x", locked[i]));
    expect_true(desc_ar_count == 0, "a descriptor was fetched from an empty ring");

    // halted by an abort, they take writes again
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlAbort));
    reg_check(RegStatus, 32'(1 << StatusHalted), '1, "STATUS after an idle abort");
    foreach (locked[i])
      strobe_sweep(locked[i], locked_bits[i], 1'b1, $sformatf("halted register 0x%03x", locked[i]));

    // reserved bits of CTRL, then ENABLE alone in byte 0
    u_apb.write_ok(RegCtrl, 32'hffff_fffc);
    reg_check(RegCtrl, 32'h0, '1, "CTRL after its reserved bits");
    reg_check(RegStatus, 32'(1 << StatusHalted), '1, "STATUS after CTRL's reserved bits");
    reg_check(RegHaltCause, 32'd1, '1, "HALT_CAUSE after CTRL's reserved bits");
    u_apb.write(RegCtrl, 32'hffff_fffd, slverr, 4'b0001);
    reg_check(RegCtrl, 32'(1 << CtrlEnable), '1, "CTRL after ENABLE with reserved bits");
    reg_check(RegStatus, 32'(1 << CtrlEnable), '1, "STATUS after ENABLE with reserved bits");
    u_apb.write_ok(RegIrqStatus, 32'hffff_fff8);
    reg_check(RegIrqStatus, 32'h0, '1, "IRQ_STATUS after its reserved bits");

    // every word past the map, each with one low address bit pattern, fails and reads zero
    u_apb.write_ok(RegWdogLimit, 32'h0000_1234);
    u_apb.write_ok(RegIrqEnable, 32'h5);
    for (int addr = 12'h05c; addr <= 12'hffc; addr += 4) begin
      logic [ApbAddrWidth-1:0] hole = ApbAddrWidth'(addr) | ApbAddrWidth'((addr >> 2) & 3);
      u_apb.read(hole, value, slverr);
      if (!slverr || value != 0) begin
        expect_true(1'b0, $sformatf("read of 0x%03x: PSLVERR %b PRDATA 0x%08x", hole, slverr,
                                    value));
      end
      u_apb.write(hole, 32'hffff_ffff, slverr);
      if (!slverr) expect_true(1'b0, $sformatf("write of 0x%03x completed without PSLVERR", hole));
      holes++;
    end
    expect_true(holes == 1001, $sformatf("%0d holes swept", holes));
    reg_check(RegCtrl, 32'(1 << CtrlEnable), '1, "CTRL after the holes");
    reg_check(RegStatus, 32'(1 << CtrlEnable), '1, "STATUS after the holes");
    reg_check(RegIrqStatus, 32'h0, '1, "IRQ_STATUS after the holes");
    reg_check(RegIrqEnable, 32'h5, '1, "IRQ_ENABLE after the holes");
    reg_check(RegHaltCause, 32'd1, '1, "HALT_CAUSE after the holes");
    reg_check(RegWdogLimit, 32'h0000_1234, '1, "WDOG_LIMIT after the holes");
    foreach (locked[i])
      reg_check(locked[i], 32'h0, '1, $sformatf("register 0x%03x after the holes", locked[i]));
    reg_check(RegSqTail, 32'h0, '1, "SQ_TAIL after the holes");
    reg_check(RegCqHead, 32'h0, '1, "CQ_HEAD after the holes");
    reg_check(RegLastStatus, 32'h0, '1, "LAST_STATUS after the holes");
    expect_true(desc_ar_count == 0 && mem_cfg.write_bursts == 0, "the sweep reached the bus");

    // a job from the bases written last
    u_apb.write_ok(RegCtrl, 32'h0);
    engine_init(0);
    desc = make_job(2, 1, 5, 24, 0, qm);
    submit_drawn(desc, 4000, job);
    run_jobs(1, job, 0, 1);
  endtask

  // CQ_TAIL, IRQ_STATUS.DONE and the last-job registers take their new values in cycle c+3
  // of the completion's B handshake in cycle c, and irq rises in c+4. Each register is read
  // back to back across the change, set up once in c+2 and once in c+3. The rings are placed
  // so that both wrap.
  task automatic test_cpl_reg_timing();
    localparam int Reads = 12;
    logic [ApbAddrWidth-1:0] regs[6] = '{
        RegCqTail, RegIrqStatus, RegLastStatus, RegLastSequence, RegLastCookieLo, RegLastCookieHi
    };
    logic [31:0] old_values[6];
    logic [31:0] new_values[6];
    bit seen_old[6];
    bit seen_new[6];
    bit seen_saturations[2];
    logic [31:0] rdata[$];
    lup_sb_job job;
    longint unsigned rung;
    longint unsigned delay;
    longint unsigned access;
    longint unsigned done;
    int entries = 0;
    int code;

    mem_cfg.drop_period = 0;
    mem_cfg.read_latency = 30;
    mem_cfg.write_latency = 20;
    engine_init(0);
    place_rings(60);
    foreach (regs[i]) old_values[i] = 32'h0;
    old_values[0] = 32'd60;

    // the first entry gives the delay from the doorbell to its response
    for (int round = 0; round <= 2 * $size(regs); round++) begin
      int which = (round - 1) / 2;
      int phase = (round - 1) % 2;
      longint unsigned count = cpl_b_count;
      code = 1 + round % 12;
      foreach (regs[i]) reg_check(regs[i], old_values[i], '1, "before the entry");
      submit_bad(code, job);
      new_values[0] = 32'((cq_head + 1) & RingMask);
      new_values[1] = 32'(1 << IrqDone);
      new_values[2] = 32'h8000_0000 | 32'(job.ring_index << 16) | 32'(code << 8) |
          32'(JobDescError);
      new_values[3] = 32'(entries);
      new_values[4] = job.desc.cookie[31:0];
      new_values[5] = job.desc.cookie[63:32];
      doorbell();
      rung = apb_done_cycle;

      // read 5 is set up in c+2 in phase 0 and in c+3 in phase 1
      if (round > 0) begin
        access = rung + delay + 2 + longint'(phase) + 1 - 10;
        read_train(regs[which], Reads, access, rdata);
      end
      while (cpl_b_count == count && cycle < rung + 5000) @(negedge clk);
      done = cpl_b_cycle;
      expect_true(cpl_b_count == count + 1, $sformatf("round %0d: no entry response", round));
      if (round == 0) begin
        delay = done - rung;
        $display("%s: entry response %0d cycles after the doorbell", test_name, delay);
      end else begin
        foreach (rdata[i]) begin
          longint unsigned setup = access - 1 + 2 * longint'(i);
          bit is_new = setup >= done + 3;
          expect_true(rdata[i] == (is_new ? new_values[which] : old_values[which]), $sformatf(
                      "register 0x%03x set up %0d cycles from c reads 0x%08x, expected 0x%08x",
                      regs[which], longint'(setup) - longint'(done), rdata[i],
                      is_new ? new_values[which] : old_values[which]));
          if (setup == done + 2) seen_old[which] = 1'b1;
          if (setup == done + 3) seen_new[which] = 1'b1;
        end
      end
      repeat (4) @(negedge clk);
      expect_true(irq_rise_cycle == done + 4, $sformatf(
                  "entry response in cycle %0d, irq rose in %0d", done, irq_rise_cycle));
      take_completions(1);
      entries++;
      old_values = new_values;
      old_values[1] = 32'h0;
    end
    foreach (regs[i])
      expect_true(seen_old[i] && seen_new[i], $sformatf(
                  "register 0x%03x was not read in both c+2 and c+3", regs[i]));

    // LAST_SATURATIONS of jobs with data, each after a descriptor error that reports none
    for (int round = 0; round < 3; round++) begin
      int phase = round - 1;
      longint unsigned count;
      logic [31:0] saturations;
      submit_bad(int'(DescMode), job);
      doorbell();
      take_completions(1);
      entries++;
      reg_check(RegLastSaturations, 32'h0, '1, "LAST_SATURATIONS after a descriptor error");
      count = cpl_b_count;
      submit_small(4100 + round, job, 2, 1, 24);
      saturations = job.result.saturations > 64'hffff_ffff ? 32'hffff_ffff :
          32'(job.result.saturations);
      expect_true(saturations != 0, "the model counts no saturation, so the change is not seen");
      doorbell();
      rung = apb_done_cycle;
      if (round > 0) begin
        access = rung + delay + 2 + longint'(phase) + 1 - 10;
        read_train(RegLastSaturations, Reads, access, rdata);
      end
      while (cpl_b_count == count && cycle < rung + 20000) @(negedge clk);
      done = cpl_b_cycle;
      if (round == 0) begin
        delay = done - rung;
        $display("%s: entry response of a job with data %0d cycles after the doorbell",
                 test_name, delay);
      end else begin
        foreach (rdata[i]) begin
          longint unsigned setup = access - 1 + 2 * longint'(i);
          bit is_new = setup >= done + 3;
          expect_true(rdata[i] == (is_new ? saturations : 32'h0), $sformatf(
                      "LAST_SATURATIONS set up %0d cycles from c reads 0x%08x, expected 0x%08x",
                      longint'(setup) - longint'(done), rdata[i], is_new ? saturations : 32'h0));
          if (setup == done + 2 + longint'(phase)) seen_saturations[phase] = 1'b1;
        end
      end
      take_completions(1);
      entries++;
    end
    expect_true(seen_saturations[0] && seen_saturations[1],
                "LAST_SATURATIONS was not read in both c+2 and c+3");
    check_idle(job, entries - 1);
  endtask

  // SQ_HEAD holds the next index from cycle r+40 (r+132 in the 16-layer build) of the last
  // R beat of the descriptor in cycle r, for a failing and a passing descriptor alike.
  // SQ_HEAD is read back to back across the change, set up once in the cycle before and once
  // in the cycle itself, with the ring wrapping from 63 to 0.
  task automatic test_sq_head_timing();
    localparam int Reads = 12;
    logic [31:0] rdata[$];
    lup_sb_job job;
    longint unsigned rung;
    longint unsigned delay;
    longint unsigned access;
    longint unsigned beat;
    longint unsigned count;
    bit seen_old[2];
    bit seen_new[2];
    int index;

    mem_cfg.drop_period = 0;
    mem_cfg.read_latency = 30;
    mem_cfg.write_latency = 20;
    engine_init(0);
    place_rings(61);

    // the first descriptor gives the delay from the doorbell to its last beat
    count = desc_r_count;
    submit_bad(int'(DescNsc), job);
    doorbell();
    rung = apb_done_cycle;
    while (desc_r_count == count && cycle < rung + 5000) @(negedge clk);
    delay = desc_r_cycle - rung;
    $display("%s: last descriptor beat %0d cycles after the doorbell", test_name, delay);
    take_completions(1);

    for (int round = 0; round < 8; round++) begin
      int passing = (round / 2) % 2;
      int phase = round % 2;
      index = sq_tail;
      count = desc_r_count;
      if (passing != 0) submit_small(4200 + round, job);
      else submit_bad(1 + round % 12, job);
      doorbell();
      rung = apb_done_cycle;

      // read 5 is set up in r+D-1 in phase 0 and in r+D in phase 1
      access = rung + delay + CheckDelay - 1 + longint'(phase) + 1 - 10;
      read_train(RegSqHead, Reads, access, rdata);
      beat = desc_r_cycle;
      expect_true(desc_r_count == count + 1, $sformatf("round %0d: %0d descriptor fetches", round,
                                                       desc_r_count - count));
      foreach (rdata[i]) begin
        longint unsigned setup = access - 1 + 2 * longint'(i);
        bit is_new = setup >= beat + CheckDelay;
        logic [31:0] expected = is_new ? 32'((index + 1) & RingMask) : 32'(index);
        expect_true(rdata[i] == expected, $sformatf(
                    "%s descriptor %0d: SQ_HEAD set up %0d cycles from r reads 0x%08x, expected 0x%08x",
                    passing != 0 ? "passing" : "failing", index, longint'(setup) - longint'(beat),
                    rdata[i], expected));
        if (setup == beat + CheckDelay - 1) seen_old[passing] = 1'b1;
        if (setup == beat + CheckDelay) seen_new[passing] = 1'b1;
      end
      take_completions(1);
    end
    foreach (seen_old[i])
      expect_true(seen_old[i] && seen_new[i], $sformatf(
                  "SQ_HEAD of a %s descriptor was not read in both r+%0d and r+%0d",
                  i != 0 ? "passing" : "failing", CheckDelay - 1, CheckDelay));
    expect_true(sq_tail < 61, "the ring did not wrap");
    check_idle(job, 8);
  endtask

  // The three interrupt bits set with IRQ_ENABLE clear, irq under every mask one cycle after
  // the register, W1C of each bit alone, and writes that must not set a bit
  task automatic test_irq_bits();
    logic [31:0] status;
    bit irq_next;
    bit irq_after;
    lup_sb_job job;
    longint unsigned rose;
    int masks[16] = '{1, 3, 2, 6, 7, 5, 4, 0, 0, 2, 0, 4, 1, 7, 0, 7};
    int mask = 0;

    mem_cfg.drop_period = 0;
    mem_cfg.read_latency = 30;
    engine_init(0);
    u_apb.write_ok(RegIrqEnable, 32'h0);
    rose = irq_rise_cycle;

    // watchdog expiry on a held descriptor, then the halt once it returns
    u_apb.write_ok(RegWdogLimit, 32'd200);
    mem_cfg.stall_read_data = 1'b1;
    submit_small(4300, job, 2);
    doorbell();
    wait_status(32'(1 << StatusHung), 32'(1 << StatusHung), 5000, "on the held descriptor");
    reg_check(RegIrqStatus, 32'(1 << IrqWdog), '1, "IRQ_STATUS when hung");
    mem_cfg.stall_read_data = 1'b0;
    wait_status(32'h3f, 32'(1 << StatusHalted), 5000, "after the held descriptor returned");
    reg_check(RegIrqStatus, 32'((1 << IrqWdog) | (1 << IrqHalt)), '1, "IRQ_STATUS after the halt");
    reg_check(RegHaltCause, 32'd4, '1, "HALT_CAUSE after the watchdog");
    reg_check(RegSqHead, 32'h0, '1, "SQ_HEAD after the watchdog");

    // the dropped descriptor runs after a restart and sets DONE
    u_apb.write_ok(RegWdogLimit, 32'h0);
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
    wait_status(32'h3f, 32'(1 << CtrlEnable), 100000, "after the restart");
    do u_apb.read_ok(RegCqTail, status); while (status == 32'h0);
    repeat (4) @(negedge clk);
    reg_check(RegIrqStatus, 32'h7, '1, "IRQ_STATUS with every cause");
    expect_true(irq_rise_cycle == rose && !irq, "irq rose with IRQ_ENABLE clear");

    // every mask, irq one cycle after IRQ_ENABLE
    foreach (masks[i]) begin
      longint unsigned access = cycle + 4;
      write_irq_at(access, RegIrqEnable, 32'(masks[i]), irq_next, irq_after);
      expect_true(irq_next == (mask != 0) && irq_after == (masks[i] != 0), $sformatf(
                  "IRQ_ENABLE 0x%0x to 0x%0x with IRQ_STATUS 0x7: irq %0d then %0d", mask,
                  masks[i], irq_next, irq_after));
      mask = masks[i];
    end

    // W1C of a masked bit leaves irq high
    write_irq_at(cycle + 4, RegIrqEnable, 32'(1 << IrqHalt), irq_next, irq_after);
    write_irq_at(cycle + 4, RegIrqStatus, 32'(1 << IrqWdog), irq_next, irq_after);
    expect_true(irq_next && irq_after, "irq fell after WDOG was cleared under a HALT mask");
    reg_check(RegIrqStatus, 32'((1 << IrqDone) | (1 << IrqHalt)), '1,
              "IRQ_STATUS after W1C of WDOG");

    // the cleared bit stays clear, and neither zeros nor reserved bits clear anything
    write_irq_at(cycle + 4, RegIrqEnable, 32'(1 << IrqWdog), irq_next, irq_after);
    expect_true(irq_next && !irq_after, "irq under the WDOG mask with WDOG clear");
    u_apb.write_ok(RegIrqStatus, 32'h0);
    u_apb.write_ok(RegIrqStatus, 32'hffff_fff8);
    u_apb.write_ok(RegIrqStatus, 32'(1 << IrqWdog));
    reg_check(RegIrqStatus, 32'((1 << IrqDone) | (1 << IrqHalt)), '1,
              "IRQ_STATUS after writes of zeros, reserved bits and a clear bit");
    expect_true(!irq, "irq high under the WDOG mask");

    // HALT then DONE under the full mask
    write_irq_at(cycle + 4, RegIrqEnable, 32'h7, irq_next, irq_after);
    expect_true(!irq_next && irq_after, "irq after the full mask");
    write_irq_at(cycle + 4, RegIrqStatus, 32'(1 << IrqHalt), irq_next, irq_after);
    expect_true(irq_next && irq_after, "irq fell with DONE still set");
    reg_check(RegIrqStatus, 32'(1 << IrqDone), '1, "IRQ_STATUS after W1C of HALT");
    write_irq_at(cycle + 4, RegIrqStatus, 32'(1 << IrqDone), irq_next, irq_after);
    expect_true(irq_next && !irq_after, "irq after the last bit was cleared");
    reg_check(RegIrqStatus, 32'h0, '1, "IRQ_STATUS after every clear");

    take_completions(1);
    check_idle(job, 0, 4);
  endtask

  // W1C of IRQ_STATUS.HALT swept across the cycle in which a descriptor read error halts the
  // engine. The descriptor fails on every fetch, and each restart fetches it again.
  task automatic test_w1c_halt_race();
    bit irq_next;
    bit irq_after;
    logic [31:0] value;
    logic slverr;
    lup_sb_job job;
    longint unsigned enable_at;
    longint unsigned delay;
    longint unsigned set_at;
    longint unsigned access;
    int early = 0;
    int same = 0;
    int late = 0;

    mem_cfg.drop_period = 0;
    mem_cfg.read_latency = 30;
    engine_init(0);
    u_apb.write_ok(RegIrqEnable, 32'(1 << IrqHalt));
    u_apb.write_ok(RegCtrl, 32'h0);
    mem_cfg.add_error_range(1'b0, SqBase, DescBytes, RespSlverr);
    submit_small(4400, job, 2);
    u_apb.write_ok(RegSqTail, 32'(sq_tail));

    // the delay from the enable to the bit
    enable_at = cycle + 4;
    apb_at(enable_at, 1'b1, RegCtrl, 32'(1 << CtrlEnable), value, slverr);
    while (irq_rise_cycle <= enable_at && cycle < enable_at + 5000) @(negedge clk);
    delay = irq_rise_cycle - 1 - enable_at;
    $display("%s: HALT set %0d cycles after the enable", test_name, delay);
    reg_check(RegHaltCause, 32'd2, '1, "HALT_CAUSE after the descriptor error");
    reg_check(RegSqHead, 32'h0, '1, "SQ_HEAD after the descriptor error");
    write_irq_at(cycle + 4, RegIrqStatus, 32'(1 << IrqHalt), irq_next, irq_after);
    expect_true(irq_next && !irq_after, "irq after HALT was cleared");

    // The bit is set in the cycle before irq rises. A write in that cycle or earlier leaves
    // it set, and a later one clears it.
    for (int k = -3; k <= 3; k++) begin
      wait_status(32'h3f, 32'(1 << StatusHalted), 5000, "before the restart");
      enable_at = cycle + 4;
      apb_at(enable_at, 1'b1, RegCtrl, 32'(1 << CtrlEnable), value, slverr);
      access = enable_at + delay - 1 + longint'(k);
      apb_at(access, 1'b1, RegIrqStatus, 32'(1 << IrqHalt), value, slverr);
      while (irq_rise_cycle <= enable_at && cycle < enable_at + 5000) @(negedge clk);
      set_at = irq_rise_cycle - 1;
      repeat (4) @(negedge clk);
      u_apb.read_ok(RegIrqStatus, value);
      $display("%s: W1C in cycle %0d, HALT set in %0d, HALT reads %0d", test_name, access,
               set_at, value[IrqHalt]);
      if (access < set_at) begin
        expect_true(value[IrqHalt] && irq, $sformatf(
                    "W1C in cycle %0d, HALT set in %0d: HALT %0d irq %0d, expected set", access,
                    set_at, value[IrqHalt], irq));
        if (access + 1 == set_at) same++;
        else early++;
        u_apb.write_ok(RegIrqStatus, 32'(1 << IrqHalt));
      end else begin
        expect_true(!value[IrqHalt] && !irq && irq_fall_cycle == access + 2, $sformatf(
                    "W1C in cycle %0d, HALT set in %0d: HALT %0d, irq fell in %0d", access,
                    set_at, value[IrqHalt], irq_fall_cycle));
        late++;
      end
      reg_check(RegHaltCause, 32'd2, '1, "HALT_CAUSE after the descriptor error");
    end
    expect_true(
        early > 0 && same > 0 && late > 0, $sformatf(
        "sweep missed a case: %0d before, %0d in the same cycle, %0d after", early, same, late));

    // the descriptor runs once its reads succeed
    mem_cfg.error_ranges.delete();
    u_apb.write_ok(RegIrqEnable, 32'(1 << IrqDone));
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
    drain(1);
    check_idle(job, 0, 2);
  endtask

  // The first cause of a halt is kept, and IRQ_STATUS.HALT follows the first one: an abort
  // followed by a descriptor read error and by a completion write error, then a descriptor
  // read error and a completion write error each followed by an abort.
  task automatic test_halt_cause_order();
    int qm[MaxUsers] = '{6, 4, 0, 0, 0, 0, 0, 0};
    lup_job_desc desc;
    lup_sb_job first;
    lup_sb_job second;
    logic [31:0] value;
    longint unsigned count;
    int entries = 0;

    mem_cfg.drop_period = 0;
    mem_cfg.read_latency = 40;
    engine_init(0);
    u_apb.write_ok(RegIrqEnable, 32'h0);

    // abort with a descriptor fetch held, whose beat then fails
    mem_cfg.add_error_range(1'b0, SqBase, DescBytes, RespSlverr, 1);
    mem_cfg.stall_read_data = 1'b1;
    submit_small(4500, first, 2);
    doorbell();
    while (desc_ar_count == 0) @(negedge clk);
    repeat (8) @(negedge clk);
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlAbort));
    reg_check(RegStatus, 32'((1 << StatusBusy) | (1 << StatusStopping)), 32'h3f,
              "STATUS aborted with a fetch held");
    mem_cfg.stall_read_data = 1'b0;
    wait_status(32'h3f, 32'(1 << StatusHalted), 5000, "after the aborted fetch failed");
    expect_true(mem_cfg.read_errors_sent == 1, "the held descriptor did not fail");
    reg_check(RegHaltCause, 32'd1, '1, "HALT_CAUSE after an abort and a descriptor error");
    reg_check(RegIrqStatus, 32'h0, '1, "IRQ_STATUS after an abort and a descriptor error");
    reg_check(RegSqHead, 32'h0, '1, "SQ_HEAD after an abort and a descriptor error");
    expect_true(cpl_aw_count == 0, "an entry was written for the dropped descriptor");
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
    take_completions(1);
    entries++;

    // abort with a completion entry held, whose write then fails
    mem_cfg.add_error_range(1'b1, CqBase + longint'(cq_head) * CplEntryBytes, CplEntryBytes,
                            RespSlverr, 1);
    set_cpl_hold(1'b1);
    count = cpl_aw_count;
    submit_small(4501, first, 2);
    sb.lose_entry(first);
    doorbell();
    while (cpl_aw_count == count) @(negedge clk);
    repeat (8) @(negedge clk);
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlAbort));
    reg_check(RegStatus, 32'((1 << StatusBusy) | (1 << StatusStopping)), 32'h3f,
              "STATUS aborted with an entry held");
    set_cpl_hold(1'b0);
    wait_status(32'h3f, 32'(1 << StatusHalted), 5000, "after the held entry failed");
    expect_true(cpl_b_errors == 1, "the held entry did not fail");
    reg_check(RegHaltCause, 32'd1, '1, "HALT_CAUSE after an abort and an entry error");
    reg_check(RegIrqStatus, 32'h0, '1, "IRQ_STATUS after an abort and an entry error");
    reg_check(RegCqTail, 32'(cq_head), '1, "CQ_TAIL after an abort and an entry error");
    reg_check(RegLastSequence, 32'(entries - 1), '1, "LAST_SEQUENCE after an entry error");
    sb.retire_lost_jobs();
    entries++;

    // a descriptor read error while the first job runs, then an abort
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
    mem_cfg.add_error_range(1'b0, SqBase + longint'((sq_tail + 1) & RingMask) * DescBytes,
                            DescBytes, RespSlverr, 1);
    desc = make_job(2, 13, 5, 96, 0, qm);
    submit(desc, null, first, JobAborted);
    submit_small(4502, second);
    count = error_beats;
    doorbell();
    while (error_beats == count) @(negedge clk);
    repeat (4) @(negedge clk);
    u_apb.read_ok(RegStatus, value);
    expect_true(value[5:0] == 6'((1 << StatusBusy) | (1 << StatusStopping)), $sformatf(
                "STATUS 0x%08x after the descriptor error", value));
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlAbort));
    wait_status(32'h3f, 32'(1 << StatusHalted), 50000, "after a descriptor error and an abort");
    reg_check(RegHaltCause, 32'd2, '1, "HALT_CAUSE after a descriptor error and an abort");
    reg_check(RegIrqStatus, 32'((1 << IrqDone) | (1 << IrqHalt)), '1,
              "IRQ_STATUS after a descriptor error and an abort");
    reg_check(RegSqHead, 32'((sq_tail - 1) & RingMask), '1, "SQ_HEAD after a descriptor error");
    take_completions(1);
    entries++;
    u_apb.write_ok(RegIrqStatus, 32'h7);

    // a completion write error while the next job runs, then an abort
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
    take_completions(1);
    entries++;
    mem_cfg.add_error_range(1'b1, CqBase + longint'(cq_head) * CplEntryBytes, CplEntryBytes,
                            RespSlverr, 1);
    count = cpl_b_errors;
    submit_small(4503, first);
    desc = make_job(2, 13, 5, 96, 0, qm);
    submit(desc, null, second, JobAborted);
    sb.lose_entry(first);
    doorbell();
    while (cpl_b_errors == count) @(negedge clk);
    repeat (4) @(negedge clk);
    u_apb.read_ok(RegStatus, value);
    expect_true(value[5:0] == 6'((1 << StatusBusy) | (1 << StatusStopping)), $sformatf(
                "STATUS 0x%08x after the entry error", value));
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlAbort));
    wait_status(32'h3f, 32'(1 << StatusHalted), 50000, "after an entry error and an abort");
    reg_check(RegHaltCause, 32'd3, '1, "HALT_CAUSE after an entry error and an abort");
    reg_check(RegIrqStatus, 32'((1 << IrqDone) | (1 << IrqHalt)), '1,
              "IRQ_STATUS after an entry error and an abort");
    take_completions(1);
    u_apb.write_ok(RegIrqStatus, 32'h7);

    // a last job after a restart
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
    submit_small(4504, first, 2);
    doorbell();
    take_completions(1);
    check_idle(first, entries + 2, 3);
  endtask

  // A CTRL write with its access phase in cycle a, then STATUS read back to back from a+1.
  // The first read must show the write's effect.
  task automatic ctrl_reads(input logic [31:0] data, input int reads, output logic [31:0] rdata[$]);
    logic [ApbAddrWidth-1:0] addrs[$];
    bit writes[$];
    logic [31:0] values[$];
    logic slverr[$];
    longint unsigned access = cycle + 4;
    addrs.push_back(RegCtrl);
    writes.push_back(1'b1);
    values.push_back(data);
    for (int i = 0; i < reads; i++) begin
      addrs.push_back(RegStatus);
      writes.push_back(1'b0);
      values.push_back(32'h0);
    end
    to_cycle(access - 2);
    u_apb.train(addrs, writes, values, rdata, slverr);
    foreach (slverr[i]) expect_true(!slverr[i], "PSLVERR in a CTRL train");
    void'(rdata.pop_front());
    expect_true(apb_done_cycle == access + 2 * longint'(reads), $sformatf(
                "CTRL train ended in cycle %0d, access in %0d", apb_done_cycle, access));
  endtask

  // CTRL takes effect in the cycle after its access phase: ENABLE set, cleared and set again
  // after a halt while idle, ENABLE cleared and an abort while a job runs
  task automatic test_ctrl_timing();
    localparam int Reads = 4;
    int qm[MaxUsers] = '{6, 6, 0, 0, 0, 0, 0, 0};
    logic [31:0] rdata[$];
    lup_job_desc desc;
    lup_sb_job job;
    logic [31:0] stopping = 32'((1 << StatusBusy) | (1 << StatusStopping));
    logic [31:0] halted = 32'(1 << StatusHalted);
    longint unsigned bursts;

    mem_cfg.drop_period = 0;
    mem_cfg.read_latency = 40;
    engine_init(0);
    u_apb.write_ok(RegCtrl, 32'h0);

    // idle
    ctrl_reads(32'(1 << CtrlEnable), Reads, rdata);
    foreach (rdata[i])
      expect_true(rdata[i] == 32'(1 << CtrlEnable), $sformatf(
                  "STATUS 0x%08x in cycle a+%0d after ENABLE was set", rdata[i], 2 * i + 1));
    ctrl_reads(32'h0, Reads, rdata);
    foreach (rdata[i])
      expect_true(rdata[i] == 32'h0, $sformatf(
                  "STATUS 0x%08x in cycle a+%0d after ENABLE was cleared", rdata[i], 2 * i + 1));
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlAbort));
    reg_check(RegStatus, halted, '1, "STATUS after an idle abort");
    ctrl_reads(32'(1 << CtrlEnable), Reads, rdata);
    foreach (rdata[i])
      expect_true(rdata[i] == 32'(1 << CtrlEnable), $sformatf(
                  "STATUS 0x%08x in cycle a+%0d after a halted engine was enabled", rdata[i],
                  2 * i + 1));

    // ENABLE cleared while a job runs: it finishes, and the engine does not halt
    desc = make_job(2, 13, 5, 96, 0, qm);
    submit_drawn(desc, 4600, job);
    bursts = mem_cfg.read_bursts;
    doorbell();
    while (mem_cfg.read_bursts < bursts + 12) @(negedge clk);
    ctrl_reads(32'h0, Reads, rdata);
    foreach (rdata[i])
      expect_true(rdata[i][5:0] == 6'(1 << StatusBusy), $sformatf(
                  "STATUS 0x%08x in cycle a+%0d after ENABLE was cleared in a job", rdata[i],
                  2 * i + 1));
    take_completions(1);
    reg_check(RegStatus, 32'h0, '1, "STATUS after the job");

    // abort while a job runs: stopping from the next cycle until it halts
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
    desc = make_job(2, 13, 5, 96, 0, qm);
    submit(desc, null, job, JobAborted);
    bursts = mem_cfg.read_bursts;
    doorbell();
    while (mem_cfg.read_bursts < bursts + 12) @(negedge clk);
    ctrl_reads(32'(1 << CtrlAbort), Reads, rdata);
    expect_true(rdata[0][5:0] == 6'(stopping), $sformatf(
                "STATUS 0x%08x in cycle a+1 after an abort in a job", rdata[0]));
    foreach (rdata[i])
      expect_true(rdata[i][5:0] == 6'(stopping) || rdata[i] == halted, $sformatf(
                  "STATUS 0x%08x in cycle a+%0d after an abort in a job", rdata[i], 2 * i + 1));
    wait_status(32'h3f, halted, 50000, "after an abort in a job");
    reg_check(RegHaltCause, 32'd1, '1, "HALT_CAUSE after an abort in a job");
    take_completions(1);

    // a job after the restart
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
    desc = make_job(2, 1, 5, 24, 0, qm);
    submit_drawn(desc, 4601, job);
    run_jobs(1, job, 2, 1);
  endtask

  // A doorbell with its access phase in cycle d, then CTRL written in cycle a = d + offset
  // and STATUS read in a+2 (set up in a+1). Returns a and the STATUS read.
  task automatic doorbell_then_ctrl(input int offset, input logic [31:0] data,
                                    output longint unsigned access, output logic [31:0] status);
    logic [ApbAddrWidth-1:0] addrs[$];
    bit writes[$];
    logic [31:0] values[$];
    logic [31:0] rdata[$];
    logic slverr[$];
    logic [31:0] unused;
    logic error;
    longint unsigned rung = cycle + 4;
    if (offset == 2) begin
      addrs = '{RegSqTail, RegCtrl, RegStatus};
      writes = '{1'b1, 1'b1, 1'b0};
      values = '{32'(sq_tail), data, 32'h0};
      to_cycle(rung - 2);
    end else begin
      addrs = '{RegCtrl, RegStatus};
      writes = '{1'b1, 1'b0};
      values = '{data, 32'h0};
      apb_at(rung, 1'b1, RegSqTail, 32'(sq_tail), unused, error);
      if (offset > 3) to_cycle(rung + longint'(offset) - 2);
    end
    u_apb.train(addrs, writes, values, rdata, slverr);
    foreach (slverr[i]) expect_true(!slverr[i], "PSLVERR in a doorbell train");
    access = apb_done_cycle - 2;
    status = rdata[rdata.size()-1];
    expect_true(access == rung + longint'(offset), $sformatf(
                "CTRL written in cycle %0d, %0d after the doorbell, expected %0d", access,
                access - rung, offset));
  endtask

  // CTRL.ENABLE cleared, and then an abort, in each cycle from just after a doorbell to the
  // end of the descriptor's checks. A descriptor whose fetch has begun when ENABLE clears
  // must still start, and no fetch may begin later. After an abort, a descriptor that has no
  // slot yet is dropped with SQ_HEAD on it and no entry. One that holds a slot completes,
  // aborted or with its own status.
  task automatic test_doorbell_race();
    int offsets[$];
    logic [31:0] status;
    logic [31:0] value;
    lup_sb_job job;
    longint unsigned access;
    longint unsigned rung;
    longint unsigned fetch_at;
    longint unsigned beat_at;
    longint unsigned fetched;
    longint unsigned beats;
    longint unsigned entries;
    int index;
    int started = 0;
    int dropped = 0;
    int halted_at_once = 0;
    int taken = 0;

    mem_cfg.drop_period = 0;
    mem_cfg.read_latency = 30;
    mem_cfg.write_latency = 20;
    engine_init(0);
    u_apb.write_ok(RegIrqEnable, 32'h0);

    // fetch and check times of a descriptor from the doorbell
    submit_bad(int'(DescStride), job);
    doorbell();
    rung = apb_done_cycle;
    while (desc_r_count == 0 && cycle < rung + 5000) @(negedge clk);
    fetch_at = desc_ar_cycle - rung;
    beat_at = desc_r_cycle - rung;
    $display("%s: descriptor read %0d cycles after the doorbell, last beat after %0d", test_name,
             fetch_at, beat_at);
    take_completions(1);
    taken++;
    for (int k = 2; k <= int'(fetch_at) + 6; k++) offsets.push_back(k);
    foreach (offsets[i]) if (offsets[i] == int'(beat_at)) offsets.delete(i);
    offsets.push_back(int'(beat_at));
    offsets.push_back(int'(beat_at) + 1);
    offsets.push_back(int'(beat_at) + int'(CheckDelay) / 2);
    for (int k = -1; k <= 2; k++) offsets.push_back(int'(beat_at + CheckDelay) + k);

    // ENABLE cleared
    foreach (offsets[i]) begin
      index = sq_tail;
      fetched = desc_ar_count;
      entries = cpl_b_count;
      submit_bad(1 + i % 12, job);
      doorbell_then_ctrl(offsets[i], 32'h0, access, status);
      expect_true(!status[CtrlEnable], $sformatf("STATUS 0x%08x after ENABLE was cleared", status));
      repeat (int'(beat_at + CheckDelay) + 100) @(negedge clk);
      if (desc_ar_count > fetched) begin
        expect_true(desc_ar_count == fetched + 1 && desc_ar_cycle <= access + 1, $sformatf(
                    "ENABLE cleared in cycle %0d: %0d fetches, the last in cycle %0d", access,
                    desc_ar_count - fetched, desc_ar_cycle));
        expect_true(cpl_b_count == entries + 1, $sformatf(
                    "ENABLE cleared %0d cycles after the doorbell: the fetched descriptor did not complete",
                    offsets[i]));
        reg_check(RegSqHead, 32'((index + 1) & RingMask), '1, "SQ_HEAD after a fetch that started");
        take_completions(1);
        u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
        started++;
      end else begin
        expect_true(cpl_b_count == entries, "an entry with no fetch");
        reg_check(RegSqHead, 32'(index), '1, "SQ_HEAD with no fetch");
        reg_check(RegStatus, 32'h0, '1, "STATUS with no fetch");
        u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
        take_completions(1);
        dropped++;
      end
      taken++;
      reg_check(RegHaltCause, 32'h0, '1, "HALT_CAUSE after ENABLE was cleared");
    end
    $display("%s: ENABLE cleared, %0d descriptors started and %0d never fetched", test_name,
             started, dropped);
    expect_true(started > 0, "no clear fell after the fetch");

    // aborts
    started = 0;
    dropped = 0;
    foreach (offsets[i]) begin
      index = sq_tail;
      fetched = desc_ar_count;
      beats = desc_r_count;
      entries = cpl_b_count;
      submit_bad(1 + i % 12, job);
      job.allow_status(JobAborted);
      doorbell_then_ctrl(offsets[i], 32'(1 << CtrlAbort), access, status);
      if (status == 32'(1 << StatusHalted)) halted_at_once++;
      else
        expect_true(status[5:0] == 6'((1 << StatusBusy) | (1 << StatusStopping)), $sformatf(
                    "STATUS 0x%08x in cycle a+1 after an abort %0d cycles after the doorbell",
                    status, offsets[i]));
      // a fetch still waiting for its data at the abort must be seen as stopping
      if (desc_ar_count > fetched && desc_ar_cycle <= access &&
          (desc_r_count == beats || desc_r_cycle > access))
        expect_true(status != 32'(1 << StatusHalted), $sformatf(
                    "halted at once by an abort in cycle %0d with a fetch from cycle %0d waiting for its data",
                    access, desc_ar_cycle));
      wait_status(32'h3f, 32'(1 << StatusHalted), 5000, "after the abort");
      repeat (20) @(negedge clk);
      expect_true(desc_ar_count <= fetched + 1 &&
                      (desc_ar_count == fetched || desc_ar_cycle <= access + 1), $sformatf(
                  "abort in cycle %0d: %0d fetches, the last in cycle %0d", access,
                  desc_ar_count - fetched, desc_ar_cycle));
      if (status == 32'(1 << StatusHalted))
        expect_true(desc_ar_count == fetched || desc_ar_cycle <= access, $sformatf(
                    "a fetch in cycle %0d after STATUS read halted, abort in cycle %0d",
                    desc_ar_cycle, access));
      reg_check(RegHaltCause, 32'd1, '1, "HALT_CAUSE after the abort");
      reg_check(RegIrqStatus, 32'h0, 32'((1 << IrqHalt) | (1 << IrqWdog)),
                "IRQ_STATUS after the abort");
      u_apb.read_ok(RegSqHead, value);
      if (value == 32'((index + 1) & RingMask)) begin
        expect_true(cpl_b_count == entries + 1, $sformatf(
                    "abort %0d cycles after the doorbell: the job in a slot wrote no entry",
                    offsets[i]));
        take_completions(1);
        u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
        started++;
      end else begin
        expect_true(value == 32'(index), $sformatf("SQ_HEAD %0d after the abort, expected %0d",
                                                   value, index));
        expect_true(cpl_b_count == entries, $sformatf(
                    "abort %0d cycles after the doorbell: an entry for a dropped descriptor",
                    offsets[i]));
        fetched = desc_ar_count;
        u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
        take_completions(1);
        expect_true(desc_ar_count == fetched + 1, "the dropped descriptor was not fetched again");
        u_apb.read_ok(RegLastStatus, value);
        expect_true(value[7:0] == 8'(JobDescError), $sformatf(
                    "LAST_STATUS 0x%08x after the dropped descriptor ran", value));
        dropped++;
      end
      taken++;
    end
    $display("%s: aborts, %0d halted at once, %0d descriptors in a slot, %0d dropped", test_name,
             halted_at_once, started, dropped);
    expect_true(started > 0 && dropped > 0 && halted_at_once > 0,
                "the aborts did not fall on every side of the fetch");

    // a job with data
    begin
      int qm[MaxUsers] = '{2, 8, 0, 0, 0, 0, 0, 0};
      lup_job_desc desc = make_job(2, 1, 5, 24, 0, qm);
      u_apb.write_ok(RegIrqEnable, 32'(1 << IrqDone));
      submit_drawn(desc, 4700, job);
      run_jobs(1, job, taken, 1);
    end
  endtask

  // halt cause races

  localparam int unsigned CauseAbort = 1;
  localparam int unsigned CauseDesc = 2;
  localparam int unsigned CauseEntry = 3;
  localparam int unsigned CauseWdog = 4;
  localparam int unsigned RaceWdogLimit = 100;
  localparam longint unsigned RaceRelease = 24;
  localparam int RaceCauseReads = 6;
  localparam int RaceAbortPairs = 3;

  typedef enum int {
    RaceAlone,
    RaceCauseTrain,
    RaceStatusTrain,
    RaceAbort
  } race_step_e;

  // One kind of race and what its rounds have measured. Every delay counts from the access
  // cycle of the ENABLE write that starts a round, and the halt end is 0 until measured.
  typedef struct {
    int unsigned cause;
    bit with_job;
    int beat;
    longint unsigned delay;
    longint unsigned halt_end;
    longint unsigned halt_seen;
    longint unsigned stall;
    longint unsigned running_until;
    longint unsigned halted_from;
    int unsigned old_cause;
    int last_sequence;
    bit seen_old;
    bit seen_new;
  } race_t;

  function automatic string race_name(race_t race);
    string name;
    case (race.cause)
      CauseDesc: name = "descriptor error";
      CauseEntry: name = "entry error";
      default: name = "watchdog expiry";
    endcase
    if (race.beat >= 0) name = $sformatf("%s on beat %0d", name, race.beat);
    return race.with_job ? {name, " with a job"} : name;
  endfunction

  // HALT_CAUSE in cycle s: the first cause of the round's halt from the cycle after it
  // arises, and an abort from the cycle after it once the halt has ended
  function automatic int unsigned race_cause_at(race_t race, longint unsigned s,
                                                longint unsigned arise,
                                                longint unsigned abort_at,
                                                longint unsigned halt_end);
    if (abort_at != 0 && (arise == 0 || abort_at < arise))
      return s > abort_at ? CauseAbort : race.old_cause;
    if (s <= arise) return race.old_cause;
    if (abort_at != 0 && halt_end != 0 && abort_at >= halt_end && s > abort_at) return CauseAbort;
    return race.cause;
  endfunction

  // An abort on an engine that an error has halted starts a new halt at once: HALT_CAUSE 1,
  // IRQ_STATUS unchanged, nothing fetched or written.
  task automatic abort_halted(inout race_t race);
    logic [31:0] irq_status;
    longint unsigned fetched = desc_ar_count;
    longint unsigned writes = mem_cfg.write_bursts;
    u_apb.read_ok(RegIrqStatus, irq_status);
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlAbort));
    reg_check(RegHaltCause, 32'(CauseAbort), '1, "HALT_CAUSE after an abort of a halted engine");
    reg_check(RegIrqStatus, irq_status, '1, "IRQ_STATUS after an abort of a halted engine");
    reg_check(RegStatus, 32'(1 << StatusHalted), '1, "STATUS after an abort of a halted engine");
    expect_true(desc_ar_count == fetched && mem_cfg.write_bursts == writes,
                "an abort of a halted engine reached the bus");
    race.old_cause = CauseAbort;
  endtask

  // One round from a disabled or halted engine. The round's jobs are written, ENABLE is set
  // in cycle rung, and the step adds reads around the error, or an abort in cycle rung +
  // offset followed by reads of HALT_CAUSE and STATUS.
  task automatic race_round(inout race_t race, input race_step_e step,
                            input longint unsigned offset = 0, input int phase = 0);
    int qm[MaxUsers] = '{2, 4, 0, 0, 0, 0, 0, 0};
    lup_job_desc desc;
    lup_plant plant;
    lup_sb_job job;
    lup_sb_job lost;
    logic [31:0] value;
    logic [31:0] irq_status;
    logic slverr;
    logic [31:0] rdata[$];
    logic [ApbAddrWidth-1:0] addrs[$];
    bit writes[$];
    logic [31:0] values[$];
    logic errors[$];
    longint unsigned rung;
    longint unsigned arise;
    longint unsigned abort_at = 0;
    longint unsigned first = 0;
    longint unsigned count;
    longint unsigned halt_end;
    longint unsigned release_at;
    int unsigned expected_cause;
    int unsigned expected_irq;
    int job_status = JobOk;
    int head;
    bit halt_irq;
    string when;

    u_apb.read_ok(RegHaltCause, value);
    expect_true(value == 32'(race.old_cause), $sformatf(
                "HALT_CAUSE %0d before a round, expected %0d", value, race.old_cause));

    // jobs
    mem_cfg.error_ranges.delete();
    if (race.cause == CauseEntry) begin
      mem_cfg.add_error_range(1'b1, CqBase + longint'(cq_head) * CplEntryBytes, CplEntryBytes,
                              RespSlverr, 1);
      submit_bad(1 + sb.jobs_submitted % 12, lost);
    end
    if (race.with_job) begin
      desc = make_job(1, 1, 5, 12, 0, qm);
      if (race.cause == CauseWdog)
        job_status = step == RaceAbort && offset < race.delay ? JobAborted : JobTimeout;
      else if (step == RaceAbort || step == RaceAlone) job_status = JobAborted;
      plant = draw(desc, 5000 + sb.jobs_submitted);
      plant.build(desc, mem_cfg.mem);
      submit(desc, job_status == JobOk ? plant : null, job, job_status);
    end
    if (race.cause == CauseEntry) sb.lose_entry(lost);
    head = sq_tail;
    if (race.cause == CauseDesc)
      mem_cfg.add_error_range(1'b0, SqBase + longint'(sq_tail) * DescBytes, DescBytes, RespSlverr,
                              1, race.beat);
    u_apb.write_ok(RegSqTail, 32'((sq_tail + (race.cause == CauseDesc ? 1 : 0)) & RingMask));
    u_apb.write_ok(RegIrqStatus, 32'h7);
    read_error_cycle = 0;
    count = cpl_b_errors;

    rung = cycle + 4;
    apb_at(rung, 1'b1, RegCtrl, 32'(1 << CtrlEnable), value, slverr);

    // The job's data is held from just after its first H read until the release, which a
    // later step can outlast.
    if (race.cause == CauseWdog) begin
      if (race.stall == 0) begin
        int key = int'((desc.h_base - HRegion) / JobStride);
        while (!first_h_read.exists(key) && cycle < rung + 5000) @(negedge clk);
        @(negedge clk);
        race.stall = cycle - rung;
      end
      to_cycle(rung + race.stall);
      mem_cfg.stall_read_data = 1'b1;
      if (race.delay != 0) begin
        release_at = rung + race.delay + RaceRelease;
        fork
          begin
            to_cycle(release_at);
            mem_cfg.stall_read_data = 1'b0;
          end
        join_none
      end
    end

    case (step)
      RaceCauseTrain: begin
        first = rung + race.delay - 3 + longint'(phase);
        read_train(RegHaltCause, RaceCauseReads, first + 1, rdata);
      end
      RaceStatusTrain: begin
        first = race.halt_seen > race.delay + 30 ? race.halt_seen - 30 : race.delay - 3;
        first = rung + first + longint'(phase);
        read_train(RegStatus, 24, first + 1, rdata);
      end
      RaceAbort: begin
        abort_at = rung + offset;
        addrs.push_back(RegCtrl);
        writes.push_back(1'b1);
        values.push_back(32'(1 << CtrlAbort));
        for (int i = 0; i < 2 * RaceAbortPairs; i++) begin
          addrs.push_back(i % 2 == 0 ? RegHaltCause : RegStatus);
          writes.push_back(1'b0);
          values.push_back(32'h0);
        end
        to_cycle(abort_at - 2);
        u_apb.train(addrs, writes, values, rdata, errors);
        foreach (errors[i]) expect_true(!errors[i], "PSLVERR in an abort train");
        void'(rdata.pop_front());
      end
      default: ;
    endcase

    // the cycle in which the error arises
    case (race.cause)
      CauseEntry: begin
        while (cpl_b_errors == count && cycle < rung + 5000) @(negedge clk);
        arise = cpl_b_errors > count ? cpl_b_cycle + 2 : 0;
      end
      CauseDesc: begin
        while (read_error_cycle == 0 && cycle < rung + 5000) @(negedge clk);
        arise = read_error_cycle != 0 ? read_error_cycle + 1 : 0;
      end
      // The job's data is held from before its first beat, so the expiry follows the
      // descriptor's last beat by the limit and the checks (interface specification, Watchdog).
      // IRQ_STATUS.WDOG, which irq follows, is set in the cycle after it.
      default: begin
        while (irq_rise_cycle <= rung &&
               cycle < rung + (race.delay == 0 ? 5000 : race.delay + RaceRelease + 200))
          @(negedge clk);
        arise = desc_r_cycle > rung ? desc_r_cycle + RaceWdogLimit + CheckDelay + 1 : 0;
        expect_true(irq_rise_cycle == arise + 2, $sformatf(
                    "%s: irq rose in cycle %0d, expected %0d for an expiry in %0d",
                    race_name(race), irq_rise_cycle, arise + 2, arise));
        if (race.delay == 0) begin
          to_cycle(arise + RaceRelease);
          mem_cfg.stall_read_data = 1'b0;
        end
      end
    endcase

    // A plain round with a job aborts it once the error has arisen, rather than let it run.
    if (step == RaceAlone && race.with_job && race.cause != CauseWdog) begin
      abort_at = cycle + 4;
      apb_at(abort_at, 1'b1, RegCtrl, 32'(1 << CtrlAbort), value, slverr);
    end
    when = $sformatf("%s, ENABLE in cycle %0d, error arising in %0d", race_name(race), rung,
                     arise);
    if (abort_at != 0) when = $sformatf("%s, abort in %0d", when, abort_at);
    expect_true(arise != 0, {when, ": the error never arose"});
    if (race.delay == 0) begin
      race.delay = arise - rung;
      $display("%s: %s arises %0d cycles after ENABLE", test_name, race_name(race), race.delay);
    end else if (abort_at == 0 || abort_at >= rung + race.delay || race.cause != CauseWdog) begin
      expect_true(arise == rung + race.delay, {when, ": the error moved"});
    end

    // STATUS polled every three cycles, which bounds the halt's end for the status trains
    do u_apb.read_ok(RegStatus, value); while (!value[StatusHalted] && cycle < rung + 5000);
    expect_true(value[StatusHalted], $sformatf("%s: STATUS 0x%08x, not halted", when, value));
    if (step == RaceAlone) race.halt_seen = apb_done_cycle - 1 - rung;
    if (race.cause == CauseWdog) mem_cfg.stall_read_data = 1'b0;

    // expected outcome
    halt_end = race.halt_end != 0 ? rung + race.halt_end : 0;
    halt_irq = abort_at == 0 || (arise != 0 && abort_at >= arise);
    expected_cause = race_cause_at(race, cycle, arise, abort_at, halt_end);
    expected_irq = (halt_irq ? 32'(1 << IrqHalt) : 0) | (race.with_job ? 32'(1 << IrqDone) : 0) |
        (race.cause == CauseWdog ? 32'(1 << IrqWdog) : 0);
    u_apb.read_ok(RegHaltCause, value);
    u_apb.read_ok(RegIrqStatus, irq_status);
    $display("%s: %s, HALT_CAUSE %0d, IRQ_STATUS 0x%0x", test_name, when, value, irq_status);
    expect_true(value == 32'(expected_cause), $sformatf("%s: HALT_CAUSE %0d, expected %0d", when,
                                                         value, expected_cause));
    expect_true(irq_status == 32'(expected_irq), $sformatf(
                "%s: IRQ_STATUS 0x%0x, expected 0x%0x", when, irq_status, expected_irq));
    reg_check(RegStatus, 32'(1 << StatusHalted), '1, {when, ": STATUS after the halt"});
    reg_check(RegSqHead, 32'(head), '1, {when, ": SQ_HEAD after the halt"});

    // reads of the step
    foreach (rdata[i]) begin
      longint unsigned s;
      case (step)
        RaceCauseTrain: begin
          s = first + 2 * longint'(i);
          expected_cause = race_cause_at(race, s, arise, 0, 0);
          expect_true(rdata[i] == 32'(expected_cause), $sformatf(
                      "%s: HALT_CAUSE set up in cycle %0d reads %0d, expected %0d", when, s,
                      rdata[i], expected_cause));
          if (s == arise) race.seen_old = 1'b1;
          if (s == arise + 1) race.seen_new = 1'b1;
        end
        RaceStatusTrain: begin
          s = first + 2 * longint'(i);
          if (rdata[i][StatusHalted]) begin
            if (race.halted_from == 0 || s - rung < race.halted_from) race.halted_from = s - rung;
            expect_true(rdata[i] == 32'(1 << StatusHalted), $sformatf(
                        "%s: STATUS set up in cycle %0d reads 0x%08x", when, s, rdata[i]));
          end else begin
            if (s - rung > race.running_until) race.running_until = s - rung;
          end
        end
        RaceAbort: begin
          s = abort_at + 1 + 2 * longint'(i);
          if (i % 2 == 0) begin
            expected_cause = race_cause_at(race, s, arise, abort_at, halt_end);
            expect_true(rdata[i] == 32'(expected_cause), $sformatf(
                        "%s: HALT_CAUSE set up in cycle %0d reads %0d, expected %0d", when, s,
                        rdata[i], expected_cause));
          end else if (halt_end != 0 && abort_at >= halt_end) begin
            expect_true(rdata[i] == 32'(1 << StatusHalted), $sformatf(
                        "%s: STATUS set up in cycle %0d reads 0x%08x, expected 0x8", when, s,
                        rdata[i]));
          end else begin
            expect_true(!rdata[i][CtrlEnable] &&
                            (rdata[i][StatusStopping] || rdata[i][StatusHalted]), $sformatf(
                        "%s: STATUS set up in cycle %0d reads 0x%08x", when, s, rdata[i]));
          end
        end
        default: ;
      endcase
    end

    // entries
    if (race.with_job) begin
      take_completions(1);
      race.last_sequence = job.entry_sequence;
      reg_check(RegLastStatus, 32'h8000_0000 | 32'(job.ring_index << 16) | 32'(job_status),
                32'h80ff_00ff, {when, ": LAST_STATUS"});
    end else begin
      sb.retire_lost_jobs();
    end
    reg_check(RegCqTail, 32'(cq_head), '1, {when, ": CQ_TAIL"});
    reg_check(RegLastSequence, 32'(race.last_sequence), '1, {when, ": LAST_SEQUENCE"});
    u_apb.write_ok(RegIrqStatus, 32'h7);
    race.old_cause = race_cause_at(race, cycle, arise, abort_at, halt_end);
  endtask

  // The first round gives the delay to the error, and an abort is then written in each cycle
  // from earliest to latest around the cycle the error arises in. The job in the other slot
  // keeps the halt going beyond the sweep.
  task automatic race_sweep(inout race_t race, input int earliest, input int latest);
    race.delay = 0;
    race_round(race, RaceAlone);
    for (int k = earliest; k <= latest; k++)
      race_round(race, RaceAbort, race.delay + longint'(k));
  endtask

  // HALT_CAUSE read in every cycle around the error of a plain round, from a HALT_CAUSE of 1.
  // With sweep_end, STATUS is read in every cycle around the end of the halt, and an abort is
  // then written in each cycle around it.
  task automatic race_halt_end(inout race_t race, input bit sweep_end);
    longint unsigned earliest;
    race.delay = 0;
    race.halt_end = 0;
    race.running_until = 0;
    race.halted_from = 0;
    race.seen_old = 1'b0;
    race.seen_new = 1'b0;
    race_round(race, RaceAlone);
    for (int phase = 0; phase < 2; phase++) begin
      abort_halted(race);
      race_round(race, RaceCauseTrain, 0, phase);
    end
    expect_true(race.seen_old && race.seen_new, $sformatf(
                "%s: HALT_CAUSE was not read in the cycle the error arose and the next",
                race_name(race)));
    if (!sweep_end) return;
    for (int phase = 0; phase < 2; phase++) race_round(race, RaceStatusTrain, 0, phase);
    expect_true(race.halted_from != 0 && race.halted_from == race.running_until + 1 &&
                race.halted_from > race.delay, $sformatf(
                "%s: STATUS running until %0d and halted from %0d cycles after ENABLE",
                race_name(race), race.running_until, race.halted_from));
    race.halt_end = race.halted_from;
    $display("%s: %s halt ends %0d cycles after ENABLE", test_name, race_name(race),
             race.halt_end);
    earliest = race.halt_end > race.delay + 2 ? race.halt_end - 2 : race.delay;
    for (longint unsigned offset = earliest; offset <= race.halt_end + 1; offset++)
      race_round(race, RaceAbort, offset);
    race.halt_end = 0;
  endtask

  // An abort written in every cycle around a completion write error, a descriptor read error
  // and a watchdog expiry, each of which arises in the cycle that HALT_CAUSE gives. An abort
  // before it is the first cause, and one in the same cycle or after it, in the same halt,
  // leaves the error's cause. An abort once the halt has ended starts a new halt with
  // HALT_CAUSE 1 and leaves IRQ_STATUS.HALT set from the error.
  task automatic test_halt_cause_race();
    race_t race;
    lup_sb_job job;
    int unsigned causes[3] = '{CauseEntry, CauseDesc, CauseWdog};

    mem_cfg.drop_period = 0;
    mem_cfg.read_latency = 30;
    mem_cfg.write_latency = 20;
    engine_init(0);
    u_apb.write_ok(RegIrqEnable, 32'(1 << IrqWdog));
    u_apb.write_ok(RegCtrl, 32'h0);

    race = '{default: 0};
    foreach (causes[i]) begin
      race.cause = causes[i];
      race.with_job = 1'b1;
      race.beat = -1;
      race.stall = 0;
      if (race.cause == CauseWdog) u_apb.write_ok(RegWdogLimit, RaceWdogLimit);

      // The entry's response is late enough that the job behind it has a slot.
      mem_cfg.write_latency = race.cause == CauseEntry ? int'(CheckDelay) + 60 : 20;
      race_sweep(race, -2, 2);

      // a 16-layer descriptor that fails on its second beat alone
      if (race.cause == CauseDesc && DescBytes > RdDataWidth / 8) begin
        race.beat = 1;
        race_sweep(race, -1, 1);
        race.beat = -1;
      end

      // The watchdog's halt ends long after its expiry, once the held data is released, and
      // its end is swept for the other causes only.
      race.with_job = race.cause == CauseWdog;
      mem_cfg.write_latency = 20;
      race_halt_end(race, race.cause != CauseWdog);
    end

    // a job after the races
    mem_cfg.error_ranges.delete();
    u_apb.write_ok(RegWdogLimit, 32'h0);
    u_apb.write_ok(RegIrqStatus, 32'h7);
    u_apb.write_ok(RegIrqEnable, 32'(1 << IrqDone));
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
    submit_small(5901, job, 2);
    doorbell();
    drain(1);
    check_idle(job, job.entry_sequence, int'(race.old_cause));
  endtask

  // CQ_HEAD written so that the completion ring is full, in each cycle around the start of an
  // entry write. An entry whose AW began before the write took effect is written, and
  // otherwise the finished job waits until software frees an entry.
  task automatic test_cq_full_race();
    logic [31:0] value;
    logic slverr;
    lup_sb_job job;
    longint unsigned rung;
    longint unsigned delay;
    longint unsigned access;
    longint unsigned count;
    int index;
    int written = 0;
    int held = 0;
    int entries = 0;

    mem_cfg.drop_period = 0;
    mem_cfg.read_latency = 30;
    mem_cfg.write_latency = 20;
    engine_init(0);
    u_apb.write_ok(RegIrqEnable, 32'h0);

    // the delay from the doorbell to the entry's AW
    count = cpl_aw_count;
    submit_bad(int'(DescUsers), job);
    doorbell();
    rung = apb_done_cycle;
    while (cpl_aw_count == count && cycle < rung + 5000) @(negedge clk);
    delay = cpl_aw_cycle - rung;
    $display("%s: entry AW %0d cycles after the doorbell", test_name, delay);
    take_completions(1);
    entries++;

    for (int k = -4; k <= 3; k++) begin
      index = cq_head;
      count = cpl_aw_count;
      submit_bad(1 + (k + 4) % 12, job);
      rung = cycle + 4;
      apb_at(rung, 1'b1, RegSqTail, 32'(sq_tail), value, slverr);
      access = rung + delay + longint'(k);
      apb_at(access, 1'b1, RegCqHead, 32'((index + 1) & RingMask), value, slverr);
      repeat (200) @(negedge clk);
      if (cpl_aw_count > count) begin
        $display("%s: ring full in cycle %0d, entry AW in %0d", test_name, access + 1,
                 cpl_aw_cycle);
        expect_true(cpl_aw_cycle <= access + 1, $sformatf(
                    "entry AW in cycle %0d with the ring full from cycle %0d", cpl_aw_cycle,
                    access + 1));
        reg_check(RegCqTail, 32'((index + 1) & RingMask), '1, "CQ_TAIL after the entry");
        written++;
      end else begin
        $display("%s: ring full in cycle %0d, entry held", test_name, access + 1);
        u_apb.read_ok(RegStatus, value);
        expect_true(value[StatusCqFull] && value[StatusBusy] && value[9:8] == 2'd1, $sformatf(
                    "STATUS 0x%08x with the finished job waiting", value));
        reg_check(RegCqTail, 32'(index), '1, "CQ_TAIL with the ring full");
        u_apb.write_ok(RegCqHead, 32'(index));
        held++;
      end
      take_completions(1);
      entries++;
    end
    expect_true(written > 0 && held > 0, $sformatf(
                "the full ring did not fall on both sides of the AW: %0d written, %0d held",
                written, held));

    begin
      int qm[MaxUsers] = '{8, 4, 0, 0, 0, 0, 0, 0};
      lup_job_desc desc = make_job(2, 1, 5, 24, 0, qm);
      u_apb.write_ok(RegIrqEnable, 32'(1 << IrqDone));
      submit_drawn(desc, 4900, job);
      run_jobs(1, job, entries);
    end
  endtask

  // A completion entry waits on a full ring for 40 watchdog limits. The held entry counts as
  // write activity, so the watchdog must not expire, and the entry is written once CQ_HEAD
  // frees the ring. The delay from the freeing write to the AW tells where the entry waited.
  // One held at the write side has its AW within HoldWriteSide cycles of the access phase,
  // and one the job engine had not composed yet comes later.
  localparam int unsigned HoldLimit = 60;
  localparam int unsigned HoldCycles = 40 * HoldLimit;
  localparam longint unsigned HoldWriteSide = 2;

  task automatic test_cq_hold_wdog();
    logic [31:0] value;
    logic slverr;
    lup_sb_job job;
    longint unsigned rung;
    longint unsigned delay;
    longint unsigned access;
    longint unsigned freed;
    longint unsigned count;
    int index;
    int entries = 0;
    int cases[3] = '{0, 0, 0};
    int last_case = 0;
    string names[3] = '{"held in the job engine", "held at the write side", "written"};

    mem_cfg.drop_period = 0;
    mem_cfg.read_latency = 30;
    mem_cfg.write_latency = 20;
    engine_init(HoldLimit);
    u_apb.write_ok(RegIrqEnable, 32'((1 << IrqDone) | (1 << IrqHalt) | (1 << IrqWdog)));

    // the delay from the doorbell to the entry's AW
    count = cpl_aw_count;
    submit_bad(int'(DescUsers), job);
    doorbell();
    rung = apb_done_cycle;
    while (cpl_aw_count == count && cycle < rung + 5000) @(negedge clk);
    delay = cpl_aw_cycle - rung;
    $display("%s: entry AW %0d cycles after the doorbell", test_name, delay);
    take_completions(1);
    entries++;

    // ring filled in each cycle around the entry's AW
    for (int k = -6; k <= 2; k++) begin
      int reached;
      index = cq_head;
      count = cpl_aw_count;
      submit_bad(1 + (k + 6) % 12, job);
      rung = cycle + 4;
      apb_at(rung, 1'b1, RegSqTail, 32'(sq_tail), value, slverr);
      access = rung + delay + longint'(k);
      apb_at(access, 1'b1, RegCqHead, 32'((index + 1) & RingMask), value, slverr);
      repeat (HoldCycles) @(negedge clk);

      if (cpl_aw_count > count) begin
        $display("%s: ring full in cycle %0d, entry AW in %0d", test_name, access + 1,
                 cpl_aw_cycle);
        expect_true(cpl_aw_cycle <= access + 1, $sformatf(
                    "entry AW in cycle %0d with the ring full from cycle %0d", cpl_aw_cycle,
                    access + 1));
        reached = 2;
      end else begin
        $display("%s: ring full in cycle %0d, entry held for %0d cycles", test_name, access + 1,
                 HoldCycles);
        expect_true(!irq, "irq high while the entry is held");
        reg_check(RegIrqStatus, 32'h0, '1, "IRQ_STATUS while the entry is held");
        reg_check(RegHaltCause, 32'h0, '1, "HALT_CAUSE while the entry is held");
        u_apb.read_ok(RegStatus, value);
        expect_true(value[StatusCqFull] && value[StatusBusy] && value[CtrlEnable] &&
                    !value[StatusHung] && !value[StatusStopping] && value[9:8] == 2'd1,
                    $sformatf("STATUS 0x%08x while the entry is held", value));
        reg_check(RegCqTail, 32'(index), '1, "CQ_TAIL while the entry is held");

        freed = cycle + 4;
        apb_at(freed, 1'b1, RegCqHead, 32'(index), value, slverr);
        while (!irq && cycle < freed + 2000) @(negedge clk);
        expect_true(cpl_aw_count > count && cpl_aw_cycle > freed, $sformatf(
                    "entry AW count %0d, last in cycle %0d, after the ring was freed in cycle %0d",
                    cpl_aw_count - count, cpl_aw_cycle, freed + 1));
        expect_true(irq, "no interrupt after the held entry");
        reg_check(RegIrqStatus, 32'(1 << IrqDone), '1, "IRQ_STATUS after the held entry");
        reached = cpl_aw_cycle <= freed + HoldWriteSide ? 1 : 0;
        $display("%s: CQ_HEAD freed in access cycle %0d, entry AW %0d cycles later, %s",
                 test_name, freed, cpl_aw_cycle - freed, names[reached]);
      end
      expect_true(reached >= last_case, $sformatf("ring full from cycle %0d: %s after a step %s",
                                                  access + 1, names[reached], names[last_case]));
      last_case = reached;
      cases[reached]++;
      reg_check(RegCqTail, 32'((index + 1) & RingMask), '1, "CQ_TAIL after the entry");
      take_completions(1);
      entries++;
    end
    $display("%s: %0d steps %s, %0d %s, %0d %s", test_name, cases[0], names[0], cases[1],
             names[1], cases[2], names[2]);
    foreach (cases[i]) expect_true(cases[i] > 0, $sformatf("no step %s", names[i]));

    cq_hold_behind_chunk(entries, job);
    check_idle(job, entries - 1);
  endtask

  // whether a Y read of the job lies in segment first or later, counted group by group
  function automatic bit late_y_read(lup_job_desc desc, int first, longint unsigned addr);
    longint unsigned offset;
    int segment;
    if (addr < desc.y_base || addr >= desc.y_base + longint'(desc.symbols) * desc.y_pitch)
      return 1'b0;
    offset = addr - desc.y_base;
    segment = int'((offset % desc.y_pitch) / longint'(lup_pkg::Lanes * VectorBytes)) *
        desc.symbols + int'(offset / desc.y_pitch);
    return segment >= first;
  endfunction

  // An entry held behind a chunk of the younger job. N is the number of write bursts that may
  // be outstanding (32, and 64 in the 16-layer build). The younger job has one user, so each of
  // its Y segments gives one chunk, and the memory returns the Y data of its first N + 1
  // segments only. Write responses are held, so the older job's chunks and the younger job's
  // first chunks take every burst. After the older job's responses, younger chunks 0 to N - 1
  // are on the bus and chunk N is the last one in the block. The full ring keeps the older
  // job's entry in the job engine until CQ_HEAD gives it room for 16 cycles, so that it
  // reaches the write DMA behind chunk N, and the ring is full again before a burst is free.
  // All responses and Y data are then given back, and chunk N alone, once, may be written
  // until CQ_HEAD frees the ring.
  task automatic cq_hold_behind_chunk(inout int entries, output lup_sb_job job);
    int qm_older[MaxUsers] = '{8, 4, 0, 0, 0, 0, 0, 0};
    int qm_younger[MaxUsers] = '{2, 0, 0, 0, 0, 0, 0, 0};
    lup_job_desc older = make_job(2, 1, 5, 24, 0, qm_older);
    lup_job_desc younger = make_job(1, int'(JobSymbols), 5, 96, 0, qm_younger);
    int bursts = int'(mem_cfg.max_write_outstanding);
    longint unsigned beat_mask = ~(longint'(WrDataWidth / 8) - 1);
    longint unsigned younger_lo = younger.llr_base[0] & beat_mask;
    longint unsigned younger_hi = younger.llr_base[0] + younger.llr_bytes(0);
    longint unsigned older_starts[$];
    longint unsigned chunks[$];
    longint unsigned aw_addrs[$];
    longint unsigned aw_cycles[$];
    int older_aws = 0;
    int younger_aws = 0;
    int order_errors = 0;
    longint unsigned responses = 0;
    longint unsigned responses_let = 0;
    bit gating = 1'b1;
    bit watching = 1'b1;
    logic [31:0] value;
    logic slverr;
    longint unsigned count;
    longint unsigned start;
    longint unsigned freed;
    longint unsigned full;
    longint unsigned entry_aw;
    longint unsigned last_aw = 0;
    int held_aws = 0;
    int behind;
    int index = cq_head;

    for (int g = 0; g < older.groups(); g++)
      for (int s = 0; s < int'(older.symbols); s++)
        for (int u = 0; u < older.users; u++)
          older_starts.push_back(older.llr_addr(u, s, int'(lup_pkg::Lanes) * g, 0) &
                                 beat_mask);
    for (int g = 0; g < younger.groups(); g++)
      for (int s = 0; s < int'(younger.symbols); s++)
        chunks.push_back(younger.llr_addr(0, s, int'(lup_pkg::Lanes) * g, 0) & beat_mask);

    u_apb.write_ok(RegWdogLimit, 32'h0);
    submit_drawn(older, 4910, job);
    submit_drawn(younger, 4911, job);
    u_apb.write_ok(RegCqHead, 32'((index + 1) & RingMask));
    count = cpl_aw_count;

    // The memory loads an R beat at the edge from the oldest burst, so the gate mirrors the
    // bursts from the handshakes and stalls R data while the next beat would be held Y data.
    fork
      begin
        longint unsigned reads[$];
        while (watching) begin
          @(negedge clk);
          if (rd_rsp.r_valid && rd_req.r_ready && rd_rsp.r.last) void'(reads.pop_front());
          if (rd_req.ar_valid && rd_rsp.ar_ready) reads.push_back(longint'(rd_req.ar.addr));
          if (wr_rsp.b_valid && wr_req.b_ready) responses++;
          if (wr_req.aw_valid && wr_rsp.aw_ready) begin
            longint unsigned addr = longint'(wr_req.aw.addr);
            aw_addrs.push_back(addr);
            aw_cycles.push_back(cycle);
            if (addr >= younger_lo && addr < younger_hi) begin
              if (younger_aws >= chunks.size() || addr != chunks[younger_aws]) order_errors++;
              younger_aws++;
            end
            foreach (older_starts[i]) if (older_starts[i] == addr) older_aws++;
          end
          mem_cfg.stall_read_data = gating && reads.size() > 0 &&
              late_y_read(younger, bursts + 1, reads[0]);
          mem_cfg.stall_write_resp = gating && responses >= responses_let;
        end
      end
      begin
      doorbell();
      start = cycle;

      // every burst taken and the Y data held, then time for the chunks of the staged segments
      while (!(older_aws == older_starts.size() && younger_aws == bursts - older_starts.size() &&
               mem_cfg.stall_read_data) && cycle < start + 40000)
        @(negedge clk);
      repeat (64 * FrameCycles) @(negedge clk);
      $display("%s: %0d chunk AWs of the older job and %0d of the younger one with responses held",
               test_name, older_aws, younger_aws);
      expect_true(older_aws == older_starts.size() && aw_addrs.size() == bursts &&
                  order_errors == 0 && mem_cfg.stall_read_data, $sformatf(
                  "%0d AWs (%0d of the older job, %0d of the younger) for %0d bursts",
                  aw_addrs.size(), older_aws, younger_aws, bursts));

      // the older job's responses, whose bursts go to younger chunks while its entry waits
      responses_let = older_starts.size();
      while (younger_aws < bursts && cycle < start + 60000) @(negedge clk);
      repeat (2 * FrameCycles) @(negedge clk);
      expect_true(responses == older_starts.size() && younger_aws == bursts &&
                  order_errors == 0 && cpl_aw_count == count, $sformatf(
                  "%0d responses, then %0d younger chunk AWs and %0d entry AWs with the ring full",
                  responses, younger_aws, cpl_aw_count - count));

      freed = cycle + 4;
      apb_at(freed, 1'b1, RegCqHead, 32'(index), value, slverr);
      full = freed + 16;
      apb_at(full, 1'b1, RegCqHead, 32'((index + 1) & RingMask), value, slverr);
      $display("%s: ring freed in access cycle %0d and full again in %0d", test_name, freed, full);
      expect_true(cpl_aw_count == count, "the entry AW came while every burst was outstanding");

      // every response and Y segment given back, and 40 limits more once the younger job has
      // read its last data and waits behind the entry
      u_apb.write_ok(RegWdogLimit, HoldLimit);
      gating = 1'b0;
      while ((last_r_cycle < full || cycle < last_r_cycle + 16 * FrameCycles) &&
             cycle < full + 40000)
        @(negedge clk);
      repeat (HoldCycles) @(negedge clk);
      foreach (aw_cycles[i]) begin
        if (aw_cycles[i] > full) begin
          held_aws++;
          if (aw_addrs[i] != chunks[bursts] || held_aws > 1)
            expect_true(1'b0, $sformatf("AW at 0x%012x in cycle %0d with the entry held",
                                        aw_addrs[i], aw_cycles[i]));
        end
      end
      $display("%s: %0d AWs in the %0d cycles the entry was held, where chunk %0d alone may come",
               test_name, held_aws, cycle - full, bursts);
      expect_true(cpl_aw_count == count, "the entry was written with the ring full");
      expect_true(responses == longint'(older_starts.size() + bursts + held_aws), $sformatf(
                  "%0d responses for %0d AWs with the entry held", responses, aw_addrs.size()));
      expect_true(!irq, "irq high while the entry is held");
      reg_check(RegIrqStatus, 32'h0, '1, "IRQ_STATUS while the entry is held");
      u_apb.read_ok(RegStatus, value);
      expect_true(value[StatusCqFull] && value[StatusBusy] && value[CtrlEnable] &&
                  !value[StatusHung] && !value[StatusStopping] && value[9:8] == 2'd2,
                  $sformatf("STATUS 0x%08x while the entry is held behind a chunk", value));

      // The younger job's frames come 64 cycles apart once its data are in, which a limit of
      // 60 cycles would cut, so the watchdog is off again before the ring is freed.
      u_apb.write_ok(RegWdogLimit, 32'h0);

      // the chunks that waited behind the entry follow it, two beats each
      freed = cycle + 4;
      apb_at(freed, 1'b1, RegCqHead, 32'(index), value, slverr);
      while (cpl_aw_count == count && cycle < freed + 2000) @(negedge clk);
      entry_aw = cpl_aw_cycle;
      take_completions(2);
      entries += 2;
      behind = chunks.size() - bursts - held_aws;
      foreach (aw_cycles[i])
        if (aw_addrs[i] >= younger_lo && aw_addrs[i] < younger_hi) last_aw = aw_cycles[i];
      $display(
          "%s: CQ_HEAD freed in access cycle %0d, entry AW %0d cycles later, %0d chunks in %0d",
          test_name, freed, longint'(entry_aw) - longint'(freed), behind,
          longint'(last_aw) - longint'(entry_aw));
      expect_true(cpl_aw_count > count && entry_aw <= freed + HoldWriteSide, $sformatf(
                  "entry AW in cycle %0d after CQ_HEAD freed the ring in access cycle %0d",
                  entry_aw, freed));
      expect_true(younger_aws == chunks.size() && order_errors == 0 && last_aw > entry_aw &&
                  last_aw <= entry_aw + 4 * longint'(behind), $sformatf(
                  "%0d chunk AWs of the younger job for %0d chunks, %0d out of order, last in %0d",
                  younger_aws, chunks.size(), order_errors, last_aw));
      watching = 1'b0;
      end
    join
  endtask

  // STATUS read back to back while two jobs overlap, while an abort drains them and while the
  // watchdog has them hung, with the rules between its fields checked on every read
  int status_reads;
  int slots_seen[3];

  function automatic void check_status_rules(logic [31:0] value, string when);
    bit enabled = value[CtrlEnable];
    bit busy = value[StatusBusy];
    bit stopping = value[StatusStopping];
    bit halted = value[StatusHalted];
    bit hung = value[StatusHung];
    int slots = int'(value[9:8]);
    status_reads++;
    if (slots <= 2) slots_seen[slots]++;
    if ((value & 32'hffff_fcc0) != 0 || slots > 2 || (slots > 0 && !busy) ||
        ((stopping || hung) && (!busy || enabled)) ||
        (halted && (busy || stopping || hung || enabled || slots != 0)))
      expect_true(1'b0, $sformatf("STATUS 0x%08x %s", value, when));
  endfunction

  task automatic poll_status(input logic [31:0] mask, input logic [31:0] target, input string when);
    logic [31:0] rdata[$];
    longint unsigned start = cycle;
    forever begin
      read_train(RegStatus, 16, cycle + 4, rdata);
      foreach (rdata[i]) check_status_rules(rdata[i], when);
      if ((rdata[rdata.size()-1] & mask) == target) break;
      if (cycle > start + 100000) begin
        expect_true(1'b0, $sformatf("STATUS 0x%08x %s after 100000 cycles", rdata[15], when));
        break;
      end
    end
  endtask

  task automatic test_status_fields();
    int qm[MaxUsers] = '{4, 6, 0, 0, 0, 0, 0, 0};
    lup_job_desc desc;
    lup_sb_job first;
    lup_sb_job second;

    status_reads = 0;
    mem_cfg.read_latency = 60;
    engine_init(0);
    u_apb.write_ok(RegIrqEnable, 32'h0);

    // two jobs in flight
    desc = make_job(2, 4, 5, 48, 0, qm);
    submit_drawn(desc, 5000, first);
    desc = make_job(2, 4, 15, 48, 0, qm);
    submit_drawn(desc, 5001, second);
    doorbell();
    poll_status(32'(1 << StatusBusy), 32'h0, "with two jobs");
    expect_true(slots_seen[2] > 0 && slots_seen[1] > 0, $sformatf(
                "SLOTS read 1 %0d times and 2 %0d times with two jobs", slots_seen[1],
                slots_seen[2]));
    take_completions(2);

    // an abort of two jobs
    desc = make_job(2, 4, 5, 48, 0, qm);
    submit(desc, null, first, JobAborted);
    desc = make_job(2, 4, 15, 48, 0, qm);
    submit(desc, null, second, JobAborted);
    slots_seen = '{0, 0, 0};
    doorbell();
    while (desc_ar_count < 4) @(negedge clk);
    repeat (300) @(negedge clk);
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlAbort));
    poll_status(32'h3f, 32'(1 << StatusHalted), "after an abort of two jobs");
    take_completions(2);

    // two jobs hung on held reads, then timed out
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
    u_apb.write_ok(RegWdogLimit, Users > 8 ? 32'd1200 : 32'd400);
    desc = make_job(2, 4, 5, 48, 0, qm);
    submit(desc, null, first, JobTimeout);
    desc = make_job(2, 4, 15, 48, 0, qm);
    submit(desc, null, second, JobTimeout);
    doorbell();
    while (desc_ar_count < 6) @(negedge clk);
    repeat (300) @(negedge clk);
    mem_cfg.stall_read_data = 1'b1;
    poll_status(32'(1 << StatusHung), 32'(1 << StatusHung), "while the watchdog runs");
    repeat (100) @(negedge clk);
    poll_status(32'(1 << StatusHung), 32'(1 << StatusHung), "while hung");
    mem_cfg.stall_read_data = 1'b0;
    poll_status(32'h3f, 32'(1 << StatusHalted), "after the watchdog");
    take_completions(2);
    reg_check(RegHaltCause, 32'd4, '1, "HALT_CAUSE after the watchdog");
    $display("%s: %0d STATUS reads, SLOTS 0, 1 and 2 read %0d, %0d and %0d times", test_name,
             status_reads, slots_seen[0], slots_seen[1], slots_seen[2]);

    u_apb.write_ok(RegWdogLimit, 32'h0);
    u_apb.write_ok(RegIrqStatus, 32'h7);
    u_apb.write_ok(RegIrqEnable, 32'(1 << IrqDone));
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
    desc = make_job(2, 1, 5, 24, 0, qm);
    submit_drawn(desc, 5002, first);
    run_jobs(1, first, 6, 4);
  endtask

  // CTRL.ENABLE = 1 written in each cycle around the end of an abort's drain. While STOPPING
  // the write is ignored and the engine halts, and once HALTED it restarts the engine. STATUS
  // is read back to back after each write, with the rules between its fields checked.
  task automatic test_enable_at_halt();
    localparam int Reads = 24;
    int qm[MaxUsers] = '{4, 4, 0, 0, 0, 0, 0, 0};
    logic [ApbAddrWidth-1:0] addrs[$];
    bit writes[$];
    logic [31:0] values[$];
    logic [31:0] rdata[$];
    logic slverr[$];
    logic [31:0] value;
    lup_job_desc desc;
    lup_sb_job job;
    longint unsigned rung;
    longint unsigned abort_at;
    longint unsigned drain;
    longint unsigned access;
    int ignored = 0;
    int accepted = 0;
    int entries = 0;
    bit was_accepted = 1'b0;

    mem_cfg.drop_period = 0;
    mem_cfg.read_latency = 40;
    mem_cfg.write_latency = 20;
    status_reads = 0;
    engine_init(0);
    u_apb.write_ok(RegIrqEnable, 32'h0);

    for (int round = 0; round <= 12; round++) begin
      desc = make_job(2, 2, 5, 48, 0, qm);
      submit(desc, null, job, JobAborted);
      rung = cycle + 4;
      apb_at(rung, 1'b1, RegSqTail, 32'(sq_tail), value, slverr[0]);
      abort_at = rung + 200;
      apb_at(abort_at, 1'b1, RegCtrl, 32'(1 << CtrlAbort), value, slverr[0]);

      // the first round finds the first read set up after the drain
      if (round == 0) begin
        forever begin
          read_train(RegStatus, Reads, cycle + 4, rdata);
          foreach (rdata[i]) check_status_rules(rdata[i], "while an abort drains");
          if (rdata[Reads-1] == 32'(1 << StatusHalted)) break;
        end
        foreach (rdata[i]) begin
          if (rdata[i] == 32'(1 << StatusHalted)) begin
            drain = apb_done_cycle - 2 * longint'(Reads - 1 - i) - 1 - abort_at;
            break;
          end
        end
        $display("%s: HALTED read from a setup %0d cycles after the abort", test_name, drain);
      end else begin
        access = abort_at + drain + longint'(round) - 8;
        addrs = '{RegCtrl};
        writes = '{1'b1};
        values = '{32'(1 << CtrlEnable)};
        repeat (Reads) begin
          addrs.push_back(RegStatus);
          writes.push_back(1'b0);
          values.push_back(32'h0);
        end
        to_cycle(access - 2);
        u_apb.train(addrs, writes, values, rdata, slverr);
        void'(rdata.pop_front());
        foreach (rdata[i]) check_status_rules(rdata[i], $sformatf(
                                              "after ENABLE = 1 %0d cycles after the abort",
                                              access - abort_at));
        wait_status(32'(1 << StatusStopping), 32'h0, 5000, "after the drain");
        u_apb.read_ok(RegStatus, value);
        if (value == 32'(1 << CtrlEnable)) begin
          accepted++;
          was_accepted = 1'b1;
        end else begin
          expect_true(value == 32'(1 << StatusHalted), $sformatf(
                      "STATUS 0x%08x after ENABLE = 1 %0d cycles after the abort", value,
                      access - abort_at));
          expect_true(!was_accepted, $sformatf(
                      "ENABLE = 1 %0d cycles after the abort ignored after an earlier one took",
                      access - abort_at));
          ignored++;
        end
        $display("%s: ENABLE = 1 %0d cycles after the abort, STATUS 0x%08x", test_name,
                 access - abort_at, value);

        // the first round read STOPPING in drain - 2 and HALTED in drain
        if (access - abort_at >= drain)
          expect_true(value == 32'(1 << CtrlEnable), $sformatf(
                      "ENABLE = 1 ignored %0d cycles after the abort, HALTED from %0d at the latest",
                      access - abort_at, drain));
        if (access - abort_at <= drain - 2)
          expect_true(value == 32'(1 << StatusHalted), $sformatf(
                      "ENABLE = 1 taken %0d cycles after the abort, STOPPING until %0d at least",
                      access - abort_at, drain - 2));
      end
      wait_status(32'(1 << StatusStopping), 32'h0, 5000, "after the drain");
      reg_check(RegHaltCause, 32'd1, '1, "HALT_CAUSE after the abort");
      take_completions(1);
      entries++;
      u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
    end
    expect_true(ignored > 0 && accepted > 0, $sformatf(
                "the writes did not fall on both sides of the halt: %0d ignored, %0d accepted",
                ignored, accepted));

    desc = make_job(2, 1, 5, 24, 0, qm);
    u_apb.write_ok(RegIrqEnable, 32'(1 << IrqDone));
    submit_drawn(desc, 5100, job);
    run_jobs(1, job, entries, 1);
  endtask
