  // job engine stub
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill <= '0;
      r_taken_q <= 1'b0;
      foreach (kill_at[s]) kill_at[s] = -1;
    end else begin
      if (act !== r_taken_q) fail("act does not follow R beats");
      r_taken_q <= r_valid && axi_req.r_ready;
      if (act) act_count++;

      for (int s = 0; s < Slots; s++) begin
        automatic job_c job = in_slot[s];
        if (rd_err[s]) begin
          if (job == null) begin
            fail("read error pulse on an empty slot");
          end else begin
            job.err_pulses++;
            if (job.err_pulses > 1)
              fail($sformatf("job %0d: more than one read error pulse", job.id));
            if (!job.has_err) fail($sformatf("job %0d: read error pulse without an error", job.id));
            if (kill_at[s] < 0 && !job.killed) kill_at[s] = cycle + 64'(KillDelay);
          end
        end
        if (kill_at[s] >= 0 && cycle >= kill_at[s]) begin
          kill_at[s] = -1;
          if (job != null && !job.killed) begin
            kill[s] <= 1'b1;
            job.killed = 1'b1;
            job.kill_cycle = cycle + 1;
          end
        end
        if (job != null && job.eoj_seen) begin
          if (!busy[s]) begin
            if (!job.killed && job.h_left() != 0)
              fail($sformatf("job %0d freed with H segments missing", job.id));
            job.done   = 1'b1;
            in_slot[s] = null;
            kill[s] <= 1'b0;
          end else if (cycle > job.last_seg_cycle + 64'(BusyDropLimit) && job.busy_must_fall()) begin
            fail($sformatf("job %0d: busy stays high after its last segment", job.id));
            job.last_seg_cycle = cycle;
          end
        end
      end
    end
  end

  // Starts go through the one driver of job_start (rd_dma_start.svh). Written from here, a
  // start asked for in the cycle in which the previous one ends would be a second write of
  // job_start in one time step, and Verilator applies such writes in code order rather than in
  // the order they ran, which drops the later start.
  slot_t start_q[$];

  task automatic start_job(job_c job);
    job_ctx_t ctx;
    job.slot  = next_slot;
    next_slot = (next_slot + 1) % Slots;
    while (in_slot[job.slot] != null) @(posedge clk);
    job.sets = $countones(job.set_starts);
    job.set_pitch = longint'(job.basepoints() * job.columns) * VectorBytes;
    job.build();
    ctx = '0;
    ctx.valid = 1'b1;
    ctx.nsc = NscWidth'((job.groups - 1) * 16 + job.last_lanes);
    ctx.groups = GroupWidth'(job.groups);
    ctx.last_mask = lane_mask_t'((1 << job.last_lanes) - 1);
    ctx.nsym = SymWidth'(job.nsym);
    ctx.users = UserCntWidth'(job.users);
    ctx.columns = UserCntWidth'(job.columns);
    ctx.stride15 = job.stride15;
    ctx.h_base = addr_t'(job.h_base);
    ctx.y_base = addr_t'(job.y_base);
    ctx.y_pitch = addr_t'(job.y_pitch);
    ctx.set_starts = job.set_starts;
    ctx.sets = (SetWidth + 1)'(job.sets);
    ctx.set_pitch = addr_t'(job.set_pitch);
    ctx.soft_input = job.soft_input;
    ctx.prior_base = addr_t'(job.prior_base);
    in_slot[job.slot] = job;
    if (job.soft_input) expect_prior_bursts(job);
    job_ctx[job.slot] <= ctx;
    start_q.push_back(slot_t'(job.slot));
    job.start_cycle = cycle;
    queue_job(job);
    @(posedge clk);
  endtask

  function automatic job_c new_job(int users, bit stride15, int groups, int last_lanes, int nsym,
                                   longint unsigned h_offset = 0, longint unsigned y_offset = 0,
                                   longint unsigned pitch_extra = 128);
    job_c job = new();
    longint unsigned window = 64'(next_id + 1) << WindowBits;
    job.id = next_id++;
    job.users = users;
    job.columns = users;
    job.stride15 = stride15;
    job.groups = groups;
    job.last_lanes = last_lanes;
    job.nsym = nsym;
    job.h_base = window + h_offset;
    job.y_base = window + YOffset + y_offset;
    job.y_pitch = longint'(groups * 16 * VectorBytes) + pitch_extra;
    job.set_starts = 13'd1;
    jobs.push_back(job);
    return job;
  endfunction

  // channel sets starting at the symbols marked in starts, bit 0 always set
  function automatic void give_sets(job_c job, bit [12:0] starts);
    job.set_starts = (starts | 13'd1) & 13'((1 << job.nsym) - 1);
  endfunction

  function automatic void random_sets(job_c job);
    bit [12:0] starts = 13'($urandom());
    if ($urandom_range(2) == 0) starts = '0;
    give_sets(job, starts);
  endfunction

  function automatic job_c random_job();
    return new_job(
        int'($urandom_range(
            Users, 1
        )),
        1'($urandom_range(
            1
        )),
        int'($urandom_range(
            4, 1
        )),
        4 * int'($urandom_range(
            4, 1
        )),
        int'($urandom_range(
            13, 1
        )),
        128 * longint'($urandom_range(
            64
        )),
        128 * longint'($urandom_range(
            64
        )),
        128 * longint'($urandom_range(
            40))
    );
  endfunction

  // a job whose H segments hold interference vectors after the users' channel estimates
  function automatic job_c new_irc_job(int users, int interference, bit stride15, int groups,
                                       int last_lanes, int nsym);
    longint unsigned h_offset = 128 * longint'($urandom_range(64));
    longint unsigned y_offset = 128 * longint'($urandom_range(64));
    longint unsigned pitch_extra = 128 * longint'($urandom_range(40));
    job_c job = new_job(users, stride15, groups, last_lanes, nsym, h_offset, y_offset, pitch_extra);
    job.columns = users + interference;
    return job;
  endfunction

  function automatic job_c random_irc_job();
    int users = int'($urandom_range(Users, 1));
    int interference = int'($urandom_range(Users - users));
    bit stride15 = 1'($urandom_range(1));
    int groups = int'($urandom_range(4, 1));
    int last_lanes = 4 * int'($urandom_range(4, 1));
    int nsym = int'($urandom_range(13, 1));
    return new_irc_job(users, interference, stride15, groups, last_lanes, nsym);
  endfunction

  // random jobs back to back, with interference vectors where asked
  task automatic random_jobs(string name, int count, bit interference);
    job_c job;
    random_memory();
    for (int i = 0; i < count; i++) begin
      job = interference ? random_irc_job() : random_job();
      random_sets(job);
      start_job(job);
      repeat ($urandom_range(40)) @(posedge clk);
    end
    wait_done(name);
  endtask

  // the second job, and the third one if given, start a cycle after the first
  task automatic start_next(job_c first, job_c second, job_c third = null);
    fork
      start_job(first);
      begin
        @(posedge clk);
        start_job(second);
        if (third != null) start_job(third);
      end
    join
  endtask

  // two jobs whose H and Y bursts cross 4 KB boundaries, beside a descriptor fetch whose beat
  // at error_offset answers with an error
  task automatic crossing_jobs(int first_users, int second_users, longint unsigned error_offset);
    job_c first;
    job_c second;
    crossing_segs = 0;
    err_addr[DescWindow+64'h1000+error_offset] = 1'b1;
    first = new_job(first_users, 1'b0, 2, 16, 3, 64'h1000 - 64'h180, 64'hF80, 64'h80);
    second = new_job(second_users, 1'b1, 3, 8, 2, 64'h2000 - 64'h80, 64'h3000 - 64'h100, 64'h180);
    fork
      begin
        start_job(first);
        start_job(second);
      end
      desc_fetch(DescWindow + 64'h1000);
    join
    wait_done("4 KB crossing");
  endtask

  function automatic void abort_job(job_c job);
    job.aborted = 1'b1;
    kill_at[job.slot] = cycle;
  endfunction

  // an abort of the first job after delay cycles, the second one started a cycle after it
  task automatic abort_first(job_c first, job_c second, int delay);
    fork
      start_job(first);
      begin
        @(posedge clk);
        start_job(second);
      end
      begin
        repeat (delay) @(posedge clk);
        abort_job(first);
      end
    join
    wait_done("abort");
    if (!first.killed) fail("aborted job was not killed");
  endtask

  task automatic wait_done(string name);
    longint limit = cycle + ScenarioTimeout;
    forever begin
      bit all_done = 1'b1;
      foreach (jobs[i]) if (!jobs[i].done) all_done = 1'b0;
      if (all_done && desc_req_valid == 1'b0 && desc_exp_addr.size() == 0) break;
      if (cycle > limit) begin
        fail({name, ": timed out"});
        foreach (jobs[i])
        if (!jobs[i].done)
          $display(
              "  job %0d slot %0d: %s, eoj %0d",
              jobs[i].id,
              jobs[i].slot,
              jobs[i].progress(),
              jobs[i].eoj_seen
          );
        $fatal(1, "scenario did not finish");
      end
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
    if (busy != '0) fail({name, ": busy after every job completed"});
    if (outstanding != 0) fail({name, ": bursts outstanding after every job completed"});
    foreach (jobs[i]) begin
      if (jobs[i].killed && jobs[i].late_ars > LateArLimit)
        fail($sformatf("job %0d issued %0d bursts after its kill", jobs[i].id, jobs[i].late_ars));
      if (jobs[i].has_err && !jobs[i].aborted && jobs[i].err_pulses != 1)
        fail($sformatf("job %0d: %0d read error pulses", jobs[i].id, jobs[i].err_pulses));
    end
    $display("[%0d] %s: done, %0d errors so far", cycle, name, errors);
    jobs.delete();
    forget_jobs();
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void init_bench();
    cycle = 0;
    ar_stall_until = 0;
    errors = 0;
    next_slot = 0;
    next_id = 0;
    desc_beat = 0;
    header_done = 0;
    prior_crossings = 0;
    rst_n = 1'b0;
    desc_req_valid = 1'b0;
    desc_req_addr = '0;
    desc_req_header = 1'b0;
    job_ctx = '0;
    job_start = '0;
  endfunction

  task automatic release_reset();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
  endtask

  // every partial group size at both strides, with descriptor reads in between
  task automatic partial_groups();
    job_c job;
    fork
      begin
        for (int st = 0; st < 2; st++) begin
          for (int q = 1; q <= 4; q++) begin
            job = new_job(
                int'($urandom_range(
                    Users, 1
                )),
                st[0],
                int'($urandom_range(
                    3, 1
                )),
                4 * q,
                int'($urandom_range(
                    3, 1))
            );
            start_job(job);
            repeat ($urandom_range(30)) @(posedge clk);
          end
        end
      end
      begin
        for (int i = 0; i < 12; i++) begin
          repeat ($urandom_range(150, 20)) @(posedge clk);
          desc_fetch(DescWindow + longint'(i * DescBytes));
        end
      end
    join
    wait_done("partial groups");
    for (int st = 0; st < 2; st++) begin
      for (int q = 1; q <= 4; q++) begin
        if (partial_seen[st][4*q] == 0)
          fail($sformatf("stride %0d, %0d lanes not covered", (st != 0) ? 15 : 5, 4 * q));
      end
    end
  endtask

  // EXOKAY on a descriptor beat, an H beat and a Y beat, none of which is an error
  task automatic exokay_beats();
    job_c job;
    longint unsigned desc = DescWindow + 64'h2000;
    exokay_sent = 0;
    job = new_job(4, 1'b0, 2, 16, 3);
    exokay_addr[desc+longint'((DescBeats-1)*BeatBytes)] = 1'b1;
    exokay_addr[job.h_base+BeatBytes] = 1'b1;
    exokay_addr[job.y_base+job.y_pitch+2*BeatBytes] = 1'b1;
    fork
      start_job(job);
      desc_fetch(desc);
    join
    wait_done("EXOKAY beats");
    if (exokay_sent != 3) fail($sformatf("%0d of 3 EXOKAY beats sent", exokay_sent));
    if (job.killed || job.err_pulses != 0 || !job.eoj_seen)
      fail("job with EXOKAY beats did not complete without error");
    if (desc_done != 1) fail("descriptor fetch with an EXOKAY beat did not complete");
  endtask

  task automatic finish_test();
    if (act_count != r_beats + longint'(DescBeats * desc_done + header_done))
      fail($sformatf("act pulses %0d for %0d beats", act_count,
                     r_beats + 64'(DescBeats * desc_done + header_done)));
    if (errors != 0) $fatal(1, "FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  endtask
