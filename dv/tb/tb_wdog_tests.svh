  // watchdog rule at the ports

  localparam int unsigned RuleLimit = 40;
  localparam int unsigned RuleShortLimit = 20;
  // long enough that the first data beat is due before e - 3
  localparam int unsigned ReadErrorLimit = 100;
  localparam int unsigned FetchBeats = DescBytes / (RdDataWidth / 8);

  typedef struct {
    longint unsigned setup;
    logic [ApbAddrWidth-1:0] addr;
    bit write;
    logic [31:0] data;
  } apb_step_t;

  // handshakes of every R beat and of the B responses to LLR writes
  longint unsigned rule_r_count;
  longint unsigned rule_aw_count;
  longint unsigned rule_w_lasts;
  longint unsigned llr_b_count;
  longint unsigned llr_b_cycle;
  longint unsigned rule_aws[$];
  int unsigned rule_cause;
  logic [31:0] rdata_unused;
  logic slverr_unused;

  initial rule_cause = 0;

  // The counts restart in reset. A clock that starts high falls at time 0, before reset and
  // with the block's outputs still random, and a handshake seen there would stay counted.
  always @(negedge clk) begin
    if (!rst_n) begin
      rule_aws.delete();
      rule_r_count = 0;
      rule_aw_count = 0;
      rule_w_lasts = 0;
      llr_b_count = 0;
      llr_b_cycle = 0;
    end else begin
      if (rd_rsp.r_valid && rd_req.r_ready) rule_r_count++;
      if (wr_req.aw_valid && wr_rsp.aw_ready) begin
        rule_aws.push_back(longint'(wr_req.aw.addr));
        rule_aw_count++;
      end
      if (wr_req.w_valid && wr_rsp.w_ready && wr_req.w.last) rule_w_lasts++;
      if (wr_rsp.b_valid && wr_req.b_ready && rule_aws.size() > 0) begin
        if (!in_cq_ring(rule_aws.pop_front())) begin
          llr_b_count++;
          llr_b_cycle = cycle;
        end
      end
    end
  end

  // helpers

  // Transfers with their setup phases in the given cycles, which rise by 2 or more. Transfers
  // two cycles apart go back to back, and a wider gap leaves the bus idle.
  task automatic apb_steps(input apb_step_t steps[$], output logic [31:0] rdata[$]);
    int first = 0;
    rdata.delete();
    @(negedge clk);
    while (first < steps.size()) begin
      logic [ApbAddrWidth-1:0] addrs[$];
      bit writes[$];
      logic [31:0] values[$];
      logic [31:0] run_data[$];
      logic errors[$];
      int last = first;
      while (last + 1 < steps.size() && steps[last+1].setup == steps[last].setup + 2) last++;
      for (int i = first; i <= last; i++) begin
        addrs.push_back(steps[i].addr);
        writes.push_back(steps[i].write);
        values.push_back(steps[i].data);
      end
      if (cycle + 1 > steps[first].setup)
        $fatal(1, "%s: setup in cycle %0d planned too late, now %0d", test_name,
               steps[first].setup, cycle);
      if (cycle + 1 < steps[first].setup) to_cycle(steps[first].setup - 1);
      u_apb.train(addrs, writes, values, run_data, errors);
      foreach (errors[i])
        expect_true(!errors[i], $sformatf("PSLVERR on 0x%03x set up in cycle %0d", addrs[i],
                                          steps[first+i].setup));
      foreach (run_data[i]) rdata.push_back(run_data[i]);
      @(negedge clk);
      first = last + 1;
    end
  endtask

  function automatic apb_step_t read_step(longint unsigned setup, logic [ApbAddrWidth-1:0] addr);
    return '{setup, addr, 1'b0, 32'h0};
  endfunction

  function automatic apb_step_t write_step(longint unsigned access,
                                           logic [ApbAddrWidth-1:0] addr, logic [31:0] data);
    return '{access - 1, addr, 1'b1, data};
  endfunction

  // Held R beats or B responses let through, count of them back to back, the first with its
  // handshake in cycle at. The memory offers a beat in the cycle after it sees no stall.
  task automatic release_reads_at(input longint unsigned at, input int count);
    longint unsigned beats = rule_r_count;
    to_cycle(at - 1);
    mem_cfg.stall_read_data = 1'b0;
    to_cycle(at + longint'(count) - 1);
    mem_cfg.stall_read_data = 1'b1;
    @(negedge clk);
    expect_true(rule_r_count == beats + longint'(count) && last_r_cycle == at + longint'(count) - 1,
                $sformatf("%0d R beats let through from cycle %0d, last in %0d",
                          rule_r_count - beats, at, last_r_cycle));
  endtask

  task automatic release_responses_at(input longint unsigned at, input int count);
    longint unsigned responses = cpl_b_count + llr_b_count;
    to_cycle(at - 1);
    mem_cfg.stall_write_resp = 1'b0;
    to_cycle(at + longint'(count) - 1);
    mem_cfg.stall_write_resp = 1'b1;
    @(negedge clk);
    expect_true(cpl_b_count + llr_b_count == responses + longint'(count) &&
                last_b_cycle == at + longint'(count) - 1, $sformatf(
                "%0d B responses let through from cycle %0d, last in %0d",
                cpl_b_count + llr_b_count - responses, at, last_b_cycle));
  endtask

  // The interrupt, enabled for IRQ_STATUS.WDOG alone, rises two cycles after the expiry.
  task automatic expect_expiry(input string what, input longint unsigned since,
                               input longint unsigned expiry);
    while (irq_rise_cycle <= since && cycle < expiry + 10) @(negedge clk);
    $display("%s: %s, expiry expected in cycle %0d, irq rose in %0d", test_name, what, expiry,
             irq_rise_cycle > since ? irq_rise_cycle : 0);
    expect_true(irq_rise_cycle == expiry + 2, $sformatf(
                "%s: irq rose in cycle %0d, expected %0d for an expiry in %0d", what,
                irq_rise_cycle > since ? irq_rise_cycle : 0, expiry + 2, expiry));
  endtask

  task automatic expect_reads(input string what, input apb_step_t steps[$],
                              input logic [31:0] rdata[$], input logic [31:0] expected[$]);
    foreach (rdata[i])
      expect_true(rdata[i] == expected[i], $sformatf(
                  "%s: 0x%03x set up in cycle %0d reads 0x%08x, expected 0x%08x", what,
                  steps[i].addr, steps[i].setup, rdata[i], expected[i]));
  endtask

  task automatic expect_halt(input string what, input int unsigned cause,
                             input logic [31:0] irq_status);
    wait_status(32'h3f, 32'(1 << StatusHalted), 20000, {what, ": halt"});
    reg_check(RegHaltCause, 32'(cause), '1, {what, ": HALT_CAUSE"});
    reg_check(RegIrqStatus, irq_status, '1, {what, ": IRQ_STATUS"});
    rule_cause = cause;
  endtask

  // a halted engine aborted, so that HALT_CAUSE reads 1 before the next expiry
  task automatic rule_rearm();
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlAbort));
    reg_check(RegHaltCause, 32'(CauseAbort), '1, "HALT_CAUSE after an abort of a halted engine");
    rule_cause = CauseAbort;
    u_apb.write_ok(RegIrqStatus, 32'h7);
  endtask

  task automatic rule_enable();
    u_apb.write_ok(RegWdogLimit, 32'h0);
    u_apb.write_ok(RegIrqStatus, 32'h7);
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
  endtask

  // A job of two users whose LLR writes are all on the bus with their responses held. It has
  // read everything and issues no further frame. held gives the responses it waits for. The
  // watchdog is off while the job runs, and a limit written afterwards applies from the next
  // handshake, because nothing restarts the count meanwhile.
  task automatic rule_held_job(input int salt, input int status, output lup_sb_job job,
                               output int held);
    int qm[MaxUsers] = '{2, 4, 0, 0, 0, 0, 0, 0};
    lup_job_desc desc = make_job(2, 1, 5, 12, 0, qm);
    lup_plant plant = draw(desc, salt);
    longint unsigned aws = rule_aw_count;
    longint unsigned start;
    plant.build(desc, mem_cfg.mem);
    submit(desc, status == JobOk ? plant : null, job, status);
    u_apb.write_ok(RegWdogLimit, 32'h0);
    mem_cfg.stall_write_resp = 1'b1;
    doorbell();
    start = cycle;
    forever begin
      longint unsigned seen = rule_aw_count;
      while ((rule_aw_count < aws + 2 || rule_w_lasts != rule_aw_count) && cycle < start + 20000)
        @(negedge clk);
      repeat (100) @(negedge clk);
      if (rule_aw_count == seen && rule_w_lasts == rule_aw_count) break;
      if (cycle > start + 20000) break;
    end
    held = int'(rule_aw_count - aws);
    expect_true(held >= 2 && rule_w_lasts == rule_aw_count && cpl_aw_waiting == 1'b0, $sformatf(
                "held job: %0d AWs, %0d W bursts in all, %0d AWs", held, rule_w_lasts,
                rule_aw_count));
  endtask

  // rounds

  // One fetch held from its request on an idle engine, which the write in access cycle rung
  // rings or enables, so that e = rung + limit + 3. Register addr is read every other cycle
  // around e from setup e + phase - 4, and STATUS around the end of the halt, which comes two
  // cycles after the last beat. With error_k set, the descriptor's failing beat is let through
  // in e + error_k - 1 instead, and in the 16-layer build variant 0 fails the first beat and
  // holds the second until e + 8, and variant 1 lets the first through at rung + 40 and fails
  // the second.
  task automatic rule_fetch_round(input int unsigned limit, input logic [ApbAddrWidth-1:0] addr,
                                  input int phase, input bit ring, input int head,
                                  input bit with_error = 1'b0, input int error_k = 0,
                                  input int variant = 0);
    apb_step_t steps[$];
    logic [31:0] rdata[$];
    logic [31:0] expected[$];
    longint unsigned rung;
    longint unsigned expiry;
    longint unsigned fetched = desc_ar_count;
    longint unsigned entries = cpl_aw_count;
    longint unsigned since;
    longint unsigned release_at;
    longint unsigned last_beat;
    longint unsigned halt_end;
    int unsigned cause = CauseWdog;
    logic [31:0] irq_status = 32'((1 << IrqHalt) | (1 << IrqWdog));
    bit expires = 1'b1;
    string what = $sformatf("fetch, limit %0d, 0x%03x, phase %0d", limit, addr, phase);

    if (with_error)
      what = $sformatf("descriptor error at %0d from the expiry, variant %0d", error_k, variant);
    mem_cfg.stall_read_data = 1'b1;
    mem_cfg.error_ranges.delete();
    if (with_error)
      mem_cfg.add_error_range(1'b0, SqBase + longint'(head) * DescBytes, DescBytes, RespSlverr,
                              -1, FetchBeats > 1 ? variant : -1);
    u_apb.write_ok(RegWdogLimit, limit);
    u_apb.write_ok(RegIrqEnable, 32'(1 << IrqWdog));
    u_apb.write_ok(RegIrqStatus, 32'h7);
    since = cycle;
    rung = cycle + 6;
    expiry = rung + longint'(limit) + 3;
    steps.push_back(write_step(rung, ring ? RegSqTail : RegCtrl,
                               ring ? 32'(sq_tail) : 32'(1 << CtrlEnable)));

    if (!with_error) begin
      for (longint unsigned s = expiry + longint'(phase) - 4; s <= expiry + longint'(phase) + 4;
           s += 2) begin
        logic [31:0] old_value;
        logic [31:0] new_value;
        if (s < rung + 3) continue;
        steps.push_back(read_step(s, addr));
        case (addr)
          RegIrqStatus: {old_value, new_value} = {32'h0, 32'(1 << IrqWdog)};
          RegCtrl: {old_value, new_value} = {32'(1 << CtrlEnable), 32'h0};
          RegStatus: {old_value, new_value} = {32'h03, 32'h16};
          default: {old_value, new_value} = {32'(rule_cause), 32'(CauseWdog)};
        endcase
        expected.push_back(s <= expiry ? old_value : new_value);
      end
      apb_steps(steps, rdata);
      void'(rdata.pop_front());
      steps.delete(0);
      expect_reads(what, steps, rdata, expected);
      expect_expiry(what, since, expiry);
      release_at = (expiry > rung + 40 ? expiry : rung + 40) + 12;
      last_beat = release_at + FetchBeats - 1;
    end else begin
      longint unsigned error_at;
      apb_steps(steps, rdata);
      if (FetchBeats > 1 && variant == 1) begin
        release_reads_at(rung + 40, 1);
        expiry = rung + 44 + longint'(limit);
      end
      error_at = expiry + longint'(error_k) - 1;
      if (FetchBeats > 1 && variant == 0) begin
        release_reads_at(error_at, 1);
        release_reads_at(expiry + 8, 1);
        last_beat = expiry + 8;
      end else begin
        release_reads_at(error_at, FetchBeats > 1 ? 1 : FetchBeats);
        last_beat = error_at;
      end
      expires = error_k >= -1;
      if (expires) expect_expiry(what, since, expiry);
      if (error_k <= -2 || (error_k == -1 && FetchBeats > 1 && variant == 0)) cause = CauseDesc;
      if (!expires) irq_status = 32'(1 << IrqHalt);
      release_at = 0;
    end
    expect_true(desc_ar_count == fetched + 1 && desc_ar_cycle > rung, $sformatf(
                "%s: %0d fetches after the write in cycle %0d", what, desc_ar_count - fetched,
                rung));

    // end of the halt, two cycles after the last beat
    if (release_at != 0) begin
      steps.delete();
      expected.delete();
      halt_end = last_beat + 2;
      for (int i = 0; i < 4; i++) begin
        longint unsigned s = halt_end + longint'(phase) - 4 + 2 * longint'(i);
        steps.push_back(read_step(s, RegStatus));
        expected.push_back(s < halt_end ? 32'h16 : 32'h08);
      end
      fork
        release_reads_at(release_at, FetchBeats);
        apb_steps(steps, rdata);
      join
      expect_reads({what, ", halt end"}, steps, rdata, expected);
    end
    expect_true(desc_r_cycle == last_beat, $sformatf("%s: last descriptor beat in cycle %0d",
                                                     what, desc_r_cycle));
    if (!expires) repeat (limit + 20) @(negedge clk);
    expect_halt(what, cause, irq_status);
    reg_check(RegSqHead, 32'(head), '1, {what, ": SQ_HEAD"});
    expect_true(cpl_aw_count == entries, {what, ": an entry was written for the dropped fetch"});
    rule_rearm();
  endtask

  // Expiry from a held descriptor fetch with each limit, each register read on both sides of
  // the expiry, and descriptor read errors around it. The descriptor runs at the end.
  task automatic rule_fetches();
    logic [ApbAddrWidth-1:0] regs[4] = '{RegIrqStatus, RegCtrl, RegStatus, RegHaltCause};
    int unsigned limits[5] = '{1, 2, 3, 40, 65537};
    lup_sb_job job;
    int head = sq_tail;
    bit ring = 1'b1;
    submit_small(6000, job);
    foreach (limits[i]) begin
      foreach (regs[r]) begin
        for (int phase = 0; phase < 2; phase++) begin
          if (limits[i] > 1000 && (r != 0 || phase != 1)) continue;
          rule_fetch_round(limits[i], regs[r], phase, ring, head);
          ring = 1'b0;
        end
      end
    end
    for (int variant = 0; variant < (FetchBeats > 1 ? 2 : 1); variant++)
      for (int k = -2; k <= 2; k++)
        rule_fetch_round(RuleLimit, RegStatus, 0, 1'b0, head, 1'b1, k, variant);
    mem_cfg.error_ranges.delete();
    mem_cfg.stall_read_data = 1'b0;
    rule_enable();
    take_completions(1);
  endtask

  typedef enum int {
    StartPlain,
    StartAbort,
    StartReadError,
    StartEnable,
    StartReads
  } start_kind_e;

  // One job whose data reads are all held from its descriptor's last beat in cycle r, so that
  // e = r + limit + 41 (r + limit + 133 in the 16-layer build). The kind adds an abort in
  // access cycle e + k, a read error on a beat let through in e + k, or, with the entry's
  // response held to cycle b, a CTRL.ENABLE = 1 in access cycle h + k or reads of register addr
  // around h = b + 3 from setup h + k - 4.
  task automatic rule_start_round(input int unsigned limit, input start_kind_e kind,
                                  input int k = 0,
                                  input logic [ApbAddrWidth-1:0] addr = RegStatus);
    int qm[MaxUsers] = '{4, 0, 0, 0, 0, 0, 0, 0};
    lup_job_desc desc = make_job(1, 1, 5, 12, 0, qm);
    lup_plant plant = draw(desc, 6100 + sb.jobs_submitted);
    lup_sb_job job;
    apb_step_t steps[$];
    logic [31:0] rdata[$];
    logic [31:0] expected[$];
    longint unsigned count = desc_r_count;
    longint unsigned since;
    longint unsigned r;
    longint unsigned expiry;
    longint unsigned moved;
    int status = JobTimeout;
    int unsigned cause = CauseWdog;
    logic [31:0] irq_status = 32'h7;
    int tail = cq_head;
    bit halt_end = kind == StartEnable || kind == StartReads;
    string what = $sformatf("start, limit %0d, kind %0d, %0d", limit, kind, k);

    if (kind == StartAbort && k < 0) begin
      status = JobAborted;
      cause = CauseAbort;
      irq_status = 32'((1 << IrqDone) | (1 << IrqWdog));
    end
    if (kind == StartReadError && k <= -2) status = JobReadError;
    plant.build(desc, mem_cfg.mem);
    submit(desc, null, job, status);
    mem_cfg.stall_read_data = 1'b0;
    mem_cfg.error_ranges.delete();
    u_apb.write_ok(RegWdogLimit, 32'h0);
    u_apb.write_ok(RegIrqEnable, halt_end ? 32'(1 << IrqHalt) : 32'(1 << IrqWdog));
    u_apb.write_ok(RegIrqStatus, 32'h7);
    since = cycle;
    doorbell();
    while (desc_r_count == count && cycle < since + 5000) @(negedge clk);
    mem_cfg.stall_read_data = 1'b1;
    r = desc_r_cycle;

    // The limit is written during the checks, in which the count restarts every cycle, so
    // that the fetch cannot expire first.
    u_apb.write_ok(RegWdogLimit, limit);
    expect_true(cycle < r + CheckDelay - 2, {what, ": limit written after the checks"});
    expiry = r + longint'(limit) + CheckDelay + 1;
    moved = expiry;

    case (kind)
      StartAbort: begin
        steps.push_back(write_step(expiry + longint'(k), RegCtrl, 32'(1 << CtrlAbort)));
        for (int i = 0; i < 5; i++) begin
          longint unsigned s = expiry + longint'(k) + 1 + 2 * longint'(i);
          steps.push_back(read_step(s, RegStatus));
          expected.push_back(s <= expiry ? 32'h106 : 32'h116);
        end
        apb_steps(steps, rdata);
        void'(rdata.pop_front());
        steps.delete(0);
        expect_reads(what, steps, rdata, expected);
      end
      StartReadError: begin
        mem_cfg.read_error_countdown = 0;
        release_reads_at(expiry + longint'(k), 1);
        if (expiry + longint'(k) + 2 < expiry) moved = expiry + longint'(k) + longint'(limit) + 4;
      end
      default: ;
    endcase
    if (!halt_end) expect_expiry(what, since, moved);
    while (cycle < moved + 4) @(negedge clk);
    if (halt_end) mem_cfg.stall_write_resp = 1'b1;
    mem_cfg.stall_read_data = 1'b0;
    mem_cfg.read_error_countdown = -1;

    if (halt_end) begin
      longint unsigned entries = cpl_aw_count;
      longint unsigned b;
      longint unsigned h;
      while (cpl_aw_count == entries && cycle < moved + 5000) @(negedge clk);
      repeat (mem_cfg.write_latency + 20) @(negedge clk);
      b = cycle + 20;
      h = b + 3;
      if (kind == StartEnable) begin
        steps.push_back(write_step(h + longint'(k), RegCtrl, 32'(1 << CtrlEnable)));
        for (int i = 0; i < 3; i++) begin
          longint unsigned s = h + longint'(k) + 1 + 2 * longint'(i);
          steps.push_back(read_step(s, RegStatus));
          if (k >= 0) expected.push_back(32'h01);
          else expected.push_back(s < h ? 32'h116 : 32'h08);
        end
        steps.push_back(read_step(h + longint'(k) + 7, RegCtrl));
        expected.push_back(k >= 0 ? 32'h1 : 32'h0);
      end else begin
        for (int i = 0; i < 4; i++) begin
          longint unsigned s = h + longint'(k) - 4 + 2 * longint'(i);
          steps.push_back(read_step(s, addr));
          case (addr)
            RegCqTail: expected.push_back(s < h ? 32'(tail) : 32'((tail + 1) & RingMask));
            RegIrqStatus:
            expected.push_back(s < h ? 32'h4 : (s == h ? 32'h5 : 32'h7));
            default: expected.push_back(s < h ? 32'h116 : 32'h08);
          endcase
        end
      end
      fork
        release_responses_at(b, 1);
        apb_steps(steps, rdata);
      join
      mem_cfg.stall_write_resp = 1'b0;
      if (kind == StartEnable) begin
        void'(rdata.pop_front());
        steps.delete(0);
      end
      expect_reads(what, steps, rdata, expected);
      expect_true(cpl_b_cycle == b, $sformatf("%s: entry response in cycle %0d, expected %0d",
                                              what, cpl_b_cycle, b));
      expect_true(irq_rise_cycle == h + 2, $sformatf(
                  "%s: irq rose in cycle %0d, expected %0d for a halt ending in %0d", what,
                  irq_rise_cycle, h + 2, h));
      reg_check(RegHaltCause, 32'(CauseWdog), '1, {what, ": HALT_CAUSE"});
      rule_cause = CauseWdog;
      take_completions(1);
      if (kind != StartEnable || k < 0) u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
    end else begin
      expect_halt(what, cause, irq_status);
      take_completions(1);
      u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
    end
    u_apb.write_ok(RegIrqStatus, 32'h7);
  endtask

  // Expiry from a job's start with several limits, an abort and a read error swept across it,
  // and the end of the halt with CTRL.ENABLE written and registers read around it
  task automatic rule_starts();
    logic [ApbAddrWidth-1:0] regs[3] = '{RegStatus, RegCqTail, RegIrqStatus};
    int unsigned limits[4] = '{1, 2, 40, 1000};
    foreach (limits[i]) rule_start_round(limits[i], StartPlain);
    for (int k = -2; k <= 2; k++) rule_start_round(RuleLimit, StartAbort, k);
    for (int k = -3; k <= 0; k++) rule_start_round(ReadErrorLimit, StartReadError, k);
    for (int k = -2; k <= 1; k++) rule_start_round(RuleLimit, StartEnable, k);
    foreach (regs[r])
      for (int phase = 0; phase < 2; phase++)
        rule_start_round(RuleLimit, StartReads, phase, regs[r]);
  endtask

  // A younger job whose data reads are all held from its descriptor's last beat, so that it
  // waits with no handshake until the watchdog kills it
  task automatic rule_younger_held(input int salt, output lup_sb_job job);
    int qm[MaxUsers] = '{2, 0, 0, 0, 0, 0, 0, 0};
    lup_job_desc desc = make_job(1, 1, 5, 12, 0, qm);
    lup_plant plant = draw(desc, salt);
    longint unsigned count = desc_r_count;
    longint unsigned start = cycle;
    plant.build(desc, mem_cfg.mem);
    submit(desc, null, job, JobTimeout);
    doorbell();
    while (desc_r_count == count && cycle < start + 20000) @(negedge clk);
    mem_cfg.stall_read_data = 1'b1;
    repeat (CheckDelay + 60) @(negedge clk);
  endtask

  // The older job's last LLR response is let through in e + k, with e set by the one before
  // it, while the younger job waits on held reads. From e - 2 on the older job times out, and
  // before it the job completes and the expiry moves behind its last response, while its
  // entry's response is held.
  task automatic rule_finish(input int k);
    lup_sb_job older;
    lup_sb_job younger;
    int held;
    longint unsigned since;
    longint unsigned anchor;
    longint unsigned expiry;
    string what = $sformatf("last LLR response at %0d from the expiry", k);
    u_apb.write_ok(RegIrqEnable, 32'(1 << IrqWdog));
    u_apb.write_ok(RegIrqStatus, 32'h7);
    since = cycle;
    rule_held_job(6200 + k, k >= -2 ? JobTimeout : JobOk, older, held);
    rule_younger_held(6250 + k, younger);
    u_apb.write_ok(RegWdogLimit, RuleLimit);
    anchor = cycle + 6 + longint'(held);
    release_responses_at(anchor - longint'(held) + 2, held - 1);
    expiry = anchor + RuleLimit + 4;
    release_responses_at(expiry + longint'(k), 1);
    if (k < -2) expiry = expiry + longint'(k) + RuleLimit + 4;
    expect_expiry(what, since, expiry);
    mem_cfg.stall_read_data = 1'b0;
    mem_cfg.stall_write_resp = 1'b0;
    expect_halt(what, CauseWdog, 32'h7);
    take_completions(2);
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
  endtask

  // A limit written in access cycle c is taken by the restart of a response in cycle a when
  // c <= a + 1. A limit of 0 written in e - 2 or earlier prevents the expiry, and the job then
  // completes once its last response is let through.
  task automatic rule_limit_write(input bit zero, input int k);
    lup_sb_job job;
    int held;
    longint unsigned since;
    longint unsigned anchor;
    longint unsigned expiry;
    bit expires = !zero || k >= -1;
    string what = zero ? $sformatf("limit 0 written at %0d from the expiry", k) :
        $sformatf("limit %0d written at %0d from a response", RuleShortLimit, k);
    u_apb.write_ok(RegIrqEnable, 32'(1 << IrqWdog));
    u_apb.write_ok(RegIrqStatus, 32'h7);
    since = cycle;
    rule_held_job(6300 + k + (zero ? 10 : 0), expires ? JobTimeout : JobOk, job, held);
    u_apb.write_ok(RegWdogLimit, RuleLimit);
    anchor = cycle + 8 + longint'(held);
    expiry = anchor + RuleLimit + 4;
    if (zero) begin
      release_responses_at(anchor - longint'(held) + 2, held - 1);
      apb_at(expiry + longint'(k), 1'b1, RegWdogLimit, 32'h0, rdata_unused, slverr_unused);
    end else begin
      fork
        release_responses_at(anchor - longint'(held) + 2, held - 1);
        apb_at(anchor + longint'(k), 1'b1, RegWdogLimit, RuleShortLimit, rdata_unused,
               slverr_unused);
      join
      if (k <= 1) expiry = anchor + RuleShortLimit + 4;
    end
    if (expires) begin
      expect_expiry(what, since, expiry);
      mem_cfg.stall_write_resp = 1'b0;
      expect_halt(what, CauseWdog, 32'h7);
      take_completions(1);
      u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
    end else begin
      repeat (3 * RuleLimit) @(negedge clk);
      reg_check(RegIrqStatus, 32'h0, '1, {what, ": IRQ_STATUS"});
      reg_check(RegStatus, 32'h103, '1, {what, ": STATUS"});
      mem_cfg.stall_write_resp = 1'b0;
      take_completions(1);
      reg_check(RegHaltCause, 32'(rule_cause), '1, {what, ": HALT_CAUSE"});
    end
    u_apb.write_ok(RegIrqStatus, 32'h7);
  endtask

  // A descriptor read error in d = e + k beside a job that waits on its held responses, with e
  // set by one of them. The job times out in every case. The failing descriptor then runs.
  task automatic rule_desc_beside(input int k);
    int qm[MaxUsers] = '{2, 0, 0, 0, 0, 0, 0, 0};
    lup_sb_job job;
    lup_sb_job next;
    int held;
    int head;
    longint unsigned since;
    longint unsigned anchor;
    longint unsigned expiry;
    longint unsigned error_at;
    longint unsigned fetched;
    string what = $sformatf("descriptor error at %0d from the expiry beside a job", k);
    u_apb.write_ok(RegIrqEnable, 32'(1 << IrqWdog));
    u_apb.write_ok(RegIrqStatus, 32'h7);
    since = cycle;
    rule_held_job(6400 + k, JobTimeout, job, held);
    mem_cfg.stall_read_data = 1'b1;
    head = sq_tail;
    mem_cfg.error_ranges.delete();
    mem_cfg.add_error_range(1'b0, SqBase + longint'(head) * DescBytes, DescBytes, RespSlverr, 1,
                            FetchBeats > 1 ? 0 : -1);
    submit_small(6450 + k, next);
    fetched = desc_ar_count;
    doorbell();
    while (desc_ar_count == fetched && cycle < since + 20000) @(negedge clk);
    u_apb.write_ok(RegWdogLimit, RuleLimit);
    anchor = cycle + 40;
    release_responses_at(anchor - longint'(held) + 2, held - 1);
    expiry = anchor + RuleLimit + 4;
    error_at = expiry + longint'(k) - 1;
    release_reads_at(error_at, FetchBeats);
    if (error_at + 2 < expiry) expiry = error_at + FetchBeats - 1 + RuleLimit + 4;
    expect_expiry(what, since, expiry);
    mem_cfg.stall_write_resp = 1'b0;
    expect_halt(what, k <= -1 ? CauseDesc : CauseWdog, 32'h7);
    reg_check(RegSqHead, 32'(head), '1, {what, ": SQ_HEAD"});
    take_completions(1);
    mem_cfg.stall_read_data = 1'b0;
    mem_cfg.error_ranges.delete();
    rule_enable();
    take_completions(1);
  endtask

  // A completion write error on the entry of the older job, whose response is let through in
  // b with x = b + 2 = e + k, while the younger job waits on held reads. The older job's last
  // LLR response sets e. The younger job times out, at e or at x + limit + 2, and its entry
  // takes the lost entry's index.
  task automatic rule_entry_error(input int k);
    lup_sb_job older;
    lup_sb_job younger;
    int held;
    int tail = cq_head;
    longint unsigned since;
    longint unsigned anchor;
    longint unsigned expiry;
    longint unsigned entries;
    longint unsigned b;
    string what = $sformatf("entry error at %0d from the expiry", k);
    u_apb.write_ok(RegIrqEnable, 32'(1 << IrqWdog));
    u_apb.write_ok(RegIrqStatus, 32'h7);
    mem_cfg.error_ranges.delete();
    mem_cfg.add_error_range(1'b1, CqBase + longint'(cq_head) * CplEntryBytes, CplEntryBytes,
                            RespSlverr, 1);
    since = cycle;
    rule_held_job(6550 + k, JobOk, older, held);
    rule_younger_held(6500 + k, younger);
    sb.lose_entry(older);
    u_apb.write_ok(RegWdogLimit, RuleLimit);

    anchor = cycle + 6;
    entries = cpl_aw_count;
    release_responses_at(anchor - longint'(held) + 1, held);
    expiry = anchor + RuleLimit + 4;
    while (cpl_aw_count == entries && cycle < expiry) @(negedge clk);
    b = expiry + longint'(k) - 2;
    release_responses_at(b, 1);
    expect_true(cpl_b_errors > 0 && cpl_b_cycle == b, $sformatf(
                "%s: entry response in cycle %0d, expected an error in %0d", what, cpl_b_cycle,
                b));
    if (k < 0) expiry = b + 2 + RuleLimit + 2;
    expect_expiry(what, since, expiry);
    mem_cfg.stall_read_data = 1'b0;
    mem_cfg.stall_write_resp = 1'b0;
    expect_halt(what, k < 0 ? CauseEntry : CauseWdog, 32'h7);
    take_completions(1);
    reg_check(RegCqTail, 32'((tail + 1) & RingMask), '1, {what, ": CQ_TAIL"});
    reg_check(RegLastSequence, 32'(younger.entry_sequence), '1, {what, ": LAST_SEQUENCE"});
    reg_check(RegLastStatus, 32'h8000_0000 | 32'(younger.ring_index << 16) | 32'(JobTimeout),
              32'h80ff_00ff, {what, ": LAST_STATUS"});
    mem_cfg.error_ranges.delete();
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
    u_apb.write_ok(RegIrqStatus, 32'h7);
  endtask

  // Every case of the watchdog rule of the interface specification, with each expiry cycle
  // taken from the handshakes and register writes at the ports
  task automatic test_wdog_rule();
    lup_sb_job job;
    mem_cfg.drop_period = 0;
    mem_cfg.read_latency = 30;
    mem_cfg.write_latency = 20;
    engine_init(0);
    rule_cause = 0;

    rule_fetches();
    rule_starts();
    for (int k = -4; k <= -1; k++) rule_finish(k);
    for (int k = -1; k <= 2; k++) rule_limit_write(1'b0, k);
    for (int k = -3; k <= -1; k++) rule_limit_write(1'b1, k);
    for (int k = -2; k <= 2; k++) rule_desc_beside(k);
    for (int k = -2; k <= 2; k++) rule_entry_error(k);

    rule_enable();
    u_apb.write_ok(RegIrqEnable, 32'(1 << IrqDone));
    submit_small(6900, job, 2);
    doorbell();
    drain(1);
    check_idle(job, job.entry_sequence, int'(rule_cause));
  endtask
