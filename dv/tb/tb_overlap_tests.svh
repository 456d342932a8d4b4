  // handover between back-to-back jobs

  localparam int unsigned BuildBudget = 600;
  localparam int unsigned MaxJobKeys = 1 << 18;

  // job of an address in the H, Y or LLR region, or -1
  function automatic int region_job(longint unsigned addr, longint unsigned region);
    if (addr < region || addr >= region + longint'(MaxJobKeys) * JobStride) return -1;
    return int'((addr - region) / JobStride);
  endfunction

  function automatic int llr_job(longint unsigned addr);
    return region_job(addr, LlrRegion);
  endfunction

  // Per job: the Y reads, the first and last LLR AW, and the last LLR response with the
  // write port's state in that cycle.
  longint unsigned y_read_addr[int][$];
  longint unsigned y_read_cycle[int][$];
  longint unsigned first_llr_aw[int];
  longint unsigned last_llr_aw[int];
  longint unsigned last_llr_b[int];
  bit last_llr_b_held[int];
  int last_llr_b_waiting[int];
  longint unsigned llr_aw_queue[$];

  always @(negedge clk) begin
    if (!rst_n) begin
      llr_aw_queue.delete();
    end else begin
      if (rd_req.ar_valid && rd_rsp.ar_ready) begin
        int job;
        job = region_job(longint'(rd_req.ar.addr), YRegion);
        if (job >= 0) begin
          y_read_addr[job].push_back(longint'(rd_req.ar.addr));
          y_read_cycle[job].push_back(cycle);
        end
      end
      if (wr_req.aw_valid && wr_rsp.aw_ready) begin
        longint unsigned addr;
        int job;
        addr = longint'(wr_req.aw.addr);
        job  = llr_job(addr);
        llr_aw_queue.push_back(addr);
        if (job >= 0) begin
          if (!first_llr_aw.exists(job)) first_llr_aw[job] = cycle;
          last_llr_aw[job] = cycle;
        end
      end

      // responses return in AW order
      if (wr_rsp.b_valid && wr_req.b_ready && llr_aw_queue.size() > 0) begin
        int job;
        job = llr_job(llr_aw_queue.pop_front());
        if (job >= 0) begin
          last_llr_b[job] = cycle;
          last_llr_b_held[job] = mem_cfg.stall_writes;
          last_llr_b_waiting[job] = (wr_req.aw_valid && !wr_rsp.aw_ready) ?
              llr_job(longint'(wr_req.aw.addr)) : -1;
        end
      end
    end
  end

  // first Y read of the job's last group, or 0
  function automatic longint unsigned last_group_read(lup_job_desc desc);
    int job = job_key(desc);
    int last = desc.groups() - 1;
    if (!y_read_addr.exists(job)) return 0;
    foreach (y_read_addr[job][i]) begin
      longint unsigned offset = (y_read_addr[job][i] - desc.y_base) % desc.y_pitch;
      int group = int'(offset / longint'(VectorBytes)) / int'(lup_pkg::Lanes);
      if (group == last) return y_read_cycle[job][i];
    end
    return 0;
  endfunction

  // Jobs of 13 symbols at changing strides and modes, so that the next job's first matrices
  // are built while the last group of the job before is equalized.
  task automatic test_overlap_halves();
    int qm[3][MaxUsers] = '{
        '{8, 4, 6, 0, 0, 0, 0, 0},
        '{2, 6, 0, 0, 0, 0, 0, 0},
        '{4, 8, 2, 6, 0, 0, 0, 0}
    };
    int users[3] = '{3, 2, 4};
    int symbols[3] = '{13, 13, 2};
    int stride[3] = '{5, 15, 5};
    int nsc[3] = '{48, 36, 24};
    int mode[3] = '{0, 1, 0};
    lup_job_desc desc[3];
    lup_sb_job job;

    engine_init(0);
    for (int j = 0; j < 3; j++) begin
      desc[j] = make_job(users[j], symbols[j], stride[j], nsc[j], Fr1Build ? 0 : mode[j], qm[j]);
      submit_drawn(desc[j], 1310 + j, job);
    end
    run_jobs(3, job, 2);

    // The next job's first H read must come before the last group's first Y read, and its
    // first LLR write within the build budget of the last write before it.
    for (int j = 1; j < 3; j++) begin
      int key = job_key(desc[j]);
      int previous = job_key(desc[j-1]);
      longint unsigned last_group = last_group_read(desc[j-1]);
      $display("%s: job %0d first H read %0d, job %0d last group read from %0d, LLR writes %0d %0d",
               test_name, j, first_h_read.exists(key) ? first_h_read[key] : 0, j - 1, last_group,
               last_llr_aw.exists(previous) ? last_llr_aw[previous] : 0,
               first_llr_aw.exists(key) ? first_llr_aw[key] : 0);
      expect_true(first_h_read.exists(key) && last_group != 0 && first_h_read[key] < last_group,
                  $sformatf("job %0d was not started before the last group of job %0d", j,
                            j - 1));
      expect_true(first_llr_aw.exists(key) && last_llr_aw.exists(previous) &&
                  first_llr_aw[key] < last_llr_aw[previous] + longint'(BuildBudget),
                  $sformatf("job %0d wrote its first LLRs a build or more after job %0d", j,
                            j - 1));
    end
  endtask

  // The first job's last write responses return while AW and W are held with the next job's
  // chunks waiting, so that its completion entry must wait for the write port.
  task automatic test_cpl_backpressure();
    int qm[2][MaxUsers] = '{'{6, 2, 4, 0, 0, 0, 0, 0}, '{8, 4, 2, 6, 0, 0, 0, 0}};
    int users[2] = '{3, 4};
    int symbols[2] = '{13, 13};
    int nsc[2] = '{36, 48};
    int hold = 0;
    lup_job_desc desc[2];
    lup_sb_job job;
    int first;
    int second;

    mem_cfg.write_latency = 400;
    engine_init(0);
    for (int j = 0; j < 2; j++) begin
      desc[j] = make_job(users[j], symbols[j], 5, nsc[j], 0, qm[j]);
      submit_drawn(desc[j], 1410 + j, job);
    end
    first  = job_key(desc[0]);
    second = job_key(desc[1]);
    doorbell();
    fork
      drain(2);
      begin
        // hold the port from the second job's first chunks until after the first job's last
        // response
        while (!first_llr_aw.exists(second)) @(negedge clk);
        repeat (16) @(negedge clk);
        mem_cfg.stall_writes = 1'b1;
        repeat (mem_cfg.write_latency + 200) @(negedge clk);
        mem_cfg.stall_writes = 1'b0;
      end
    join
    check_idle(job, 1);

    if (last_llr_b_waiting.exists(first)) hold = last_llr_b_waiting[first];
    $display("%s: first LLR write of job 1 in cycle %0d, last response of job 0 in %0d, %s",
             test_name, first_llr_aw.exists(second) ? first_llr_aw[second] : 0,
             last_llr_b.exists(first) ? last_llr_b[first] : 0,
             last_llr_b_held.exists(first) && last_llr_b_held[first] ? "port held" : "port free");
    expect_true(last_llr_b.exists(first) && last_llr_b_held[first] && hold == second, $sformatf(
                "job 0's last response did not return while job 1's AW was held (job %0d waits)",
                hold));
  endtask

  // The memory raises AWREADY only in the cycle after it sees WVALID, as AXI4 lets a
  // subordinate do, and takes W beats ahead of their AW. Two jobs must complete with every LLR
  // and both completion entries written.
  task automatic test_aw_waits_w();
    int qm[2][MaxUsers] = '{'{2, 4, 6, 4, 0, 0, 0, 0}, '{6, 2, 0, 0, 0, 0, 0, 0}};
    lup_job_desc desc;
    lup_sb_job job;

    mem_cfg.aw_waits_w = 1'b1;
    engine_init(0);
    desc = make_job(4, 2, 5, 36, 0, qm[0]);
    submit_drawn(desc, 3300, job);
    desc = make_job(2, 3, 15, 48, 0, qm[1]);
    submit_drawn(desc, 3301, job);
    run_jobs(2, job, 1);
    expect_true(mem_cfg.write_bursts > 2, $sformatf("%0d write bursts", mem_cfg.write_bursts));
  endtask
