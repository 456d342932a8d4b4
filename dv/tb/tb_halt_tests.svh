  // halts with a descriptor fetch in flight

  // The completion entry of the first job gets an error response while the next descriptor's
  // read data is held back. The descriptor is dropped with the head on it, no entry is written
  // for it, and a restart fetches it again and runs it.
  task automatic test_cpl_error_fetch();
    lup_sb_job first;
    lup_sb_job second;
    logic [31:0] value;
    int fetched;

    mem_cfg.read_latency = 40;
    mem_cfg.drop_period  = 0;
    engine_init(0);
    u_apb.write_ok(RegIrqEnable, 32'h7);
    mem_cfg.add_error_range(1'b1, CqBase, CplEntryBytes, RespSlverr, 1);
    submit_small(900, first);
    submit_small(901, second);
    sb.lose_entry(first);

    // only the first descriptor is visible until its entry is addressed
    set_cpl_hold(1'b1);
    u_apb.write_ok(RegSqTail, 32'(first.ring_index + 1));
    while (cpl_aw_count == 0) @(negedge clk);
    mem_cfg.stall_read_data = 1'b1;
    fetched = int'(desc_ar_count);
    doorbell();
    while (int'(desc_ar_count) == fetched) @(negedge clk);
    repeat (10) @(negedge clk);
    set_cpl_hold(1'b0);

    // the entry fails while the fetch waits for its data
    while (cpl_b_count == 0) @(negedge clk);
    expect_true(cpl_b_errors == 1, "the first entry did not get its error response");
    expect_true(last_r_cycle < desc_ar_cycle, $sformatf(
                "descriptor AR in cycle %0d, R beat in cycle %0d before the entry error in %0d",
                desc_ar_cycle, last_r_cycle, cpl_b_cycle));
    repeat (20) @(negedge clk);
    u_apb.read_ok(RegStatus, value);
    expect_true(!value[CtrlEnable] && !value[StatusHalted], $sformatf(
                "STATUS 0x%08x with the descriptor fetch held", value));
    mem_cfg.stall_read_data = 1'b0;
    wait_status(32'h3f, 32'(1 << StatusHalted), 5000, "entry error during a fetch");
    repeat (100) @(negedge clk);
    reg_check(RegSqHead, 32'(second.ring_index), '1,
              "SQ_HEAD after an entry error during a fetch");
    reg_check(RegCqTail, 32'(cq_head), '1, "CQ_TAIL after an entry error during a fetch");
    reg_check(RegHaltCause, 32'd3, 32'hff, "HALT_CAUSE after an entry error during a fetch");
    reg_check(RegIrqStatus, 32'(1 << IrqHalt), '1,
              "IRQ_STATUS after an entry error during a fetch");
    reg_check(RegLastStatus, 32'h0, '1, "LAST_STATUS after an entry error during a fetch");
    expect_true(cpl_aw_count == 1 && cpl_b_count == 1, $sformatf(
                "%0d entries addressed, %0d answered for one job", cpl_aw_count, cpl_b_count));
    u_apb.write_ok(RegIrqStatus, 32'h7);

    // restart: the dropped descriptor is fetched again and its entry takes the failed index
    fetched = int'(desc_ar_count);
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
    drain(1);
    expect_true(int'(desc_ar_count) == fetched + 1, "the dropped descriptor was not fetched again");
    check_idle(second, 1, 3);
  endtask
