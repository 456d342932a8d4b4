  // resets with write bursts open

  // The caller holds write responses from its chosen point on, so the bursts that the memory
  // has accepted are still open when the reset comes, whatever the write DMA's timing.
  task automatic reset_with_writes_open(input lup_sb_job job, input bit all_written,
                                        input string when);
    logic [31:0] value;
    logic slverr;
    longint unsigned access;
    longint unsigned checked = sb.llr_bytes_checked;
    int open = u_mem.wr_outstanding;

    expect_true(mem_cfg.stall_write_resp && open > 0, $sformatf(
                "%0d write bursts open at the reset %s", open, when));
    sb.check_llrs(job, !all_written);
    $display("%s: reset %s, %0d write bursts open, %0d LLR bytes written before it", test_name,
             when, open, sb.llr_bytes_checked - checked);

    reset_block(1'b1, 1'b0, 4, 0, 0, 1'b0, value, slverr, access);
    mem_cfg.stall_write_resp = 1'b0;
    check_reset_values({"after the reset ", when});
  endtask

  // Resets at the first LLR burst, with 16 bursts open, with the write DMA's whole window
  // open and with the completion entry open. Every LLR byte written before a reset must hold
  // the model's value, and a new job then runs to completion.
  task automatic test_reset_write_bursts();
    int qm[MaxUsers] = '{6, 6, 6, 0, 0, 0, 0, 0};
    int depths[3] = '{1, 16, int'(mem_cfg.max_write_outstanding)};
    lup_job_desc desc;
    lup_plant plant;
    lup_sb_job job;

    // LLR bursts held open
    foreach (depths[i]) begin
      desc  = make_job(3, 13, 5, 96, 0, qm);
      plant = draw(desc, 3100 + i);
      plant.build(desc, mem_cfg.mem);
      engine_init(0);
      submit(desc, plant, job, JobAborted, 0, 1'b1);
      mem_cfg.stall_write_resp = 1'b1;
      doorbell();
      while (u_mem.wr_outstanding < depths[i]) @(negedge clk);
      reset_with_writes_open(job, 1'b0, $sformatf("at LLR burst %0d", depths[i]));
    end

    // The completion entry is written once every LLR write has its response, and CQ_TAIL
    // moves only with the entry's own response.
    desc  = make_job(2, 2, 5, 24, 0, qm);
    plant = draw(desc, 3103);
    plant.build(desc, mem_cfg.mem);
    engine_init(0);
    clear_port_events();
    submit(desc, plant, job, JobAborted, 0, 1'b1);
    doorbell();
    while (cpl_aw_count == 0 || u_mem.wr_outstanding == 0) @(negedge clk);
    mem_cfg.stall_write_resp = 1'b1;
    reg_check(RegCqTail, 32'h0, '1, "CQ_TAIL with the completion entry's response held");
    reset_with_writes_open(job, 1'b1, "with the completion entry open");

    // a job from reset
    engine_init(0);
    desc = make_job(3, 2, 5, 48, 0, qm);
    submit_drawn(desc, 3104, job);
    run_jobs(1, job, 0);
  endtask
