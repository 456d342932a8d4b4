  localparam longint unsigned PriorOffset = 64'h800000;
  localparam int unsigned PageBytes = 4096;

  // prior bursts of a soft-input job: one burst of U beats for each group and symbol, split at
  // every 4 KB boundary
  function automatic void expect_prior_bursts(job_c job);
    job.prior_bursts.delete();
    for (int s = 0; s < job.nsym; s++) begin
      for (int g = 0; g < job.groups; g++) begin
        longint unsigned a = job.prior_base + 128 + longint'((s * job.groups + g) * job.users) * 128;
        int left = job.users;
        while (left > 0) begin
          int room = int'((PageBytes - (a % PageBytes)) / BeatBytes);
          int beats = (left < room) ? left : room;
          job.prior_bursts[a] = beats;
          a += longint'(beats * BeatBytes);
          left -= beats;
        end
      end
    end
  endfunction

  function automatic bit in_prior_region(job_c job, longint unsigned addr);
    longint unsigned size = 128 + longint'(job.nsym * job.groups * job.users) * 128;
    return job.soft_input && addr >= job.prior_base && addr < job.prior_base + size;
  endfunction

  function automatic void note_prior_burst(longint unsigned addr, int beats);
    foreach (in_slot[s]) begin
      if (in_slot[s] != null && in_prior_region(in_slot[s], addr)) begin
        if (addr < in_slot[s].prior_base + 128) begin
          fail($sformatf("job %0d reads its prior header at %h", in_slot[s].id, addr));
        end else if (!in_slot[s].prior_bursts.exists(addr)) begin
          fail($sformatf("job %0d: prior burst at %h is not in the model", in_slot[s].id, addr));
        end else begin
          if (in_slot[s].prior_bursts[addr] != beats)
            fail($sformatf("job %0d: prior burst at %h of %0d beats, expected %0d",
                           in_slot[s].id, addr, beats, in_slot[s].prior_bursts[addr]));
          in_slot[s].prior_bursts.delete(addr);
        end
      end
    end
  endfunction

  function automatic job_c new_soft_job(int users, bit stride15, int groups, int last_lanes,
                                        int nsym, longint unsigned prior_offset = 0);
    job_c job = new_job(users, stride15, groups, last_lanes, nsym);
    job.soft_input = 1'b1;
    job.prior_base = (64'(job.id + 1) << WindowBits) + PriorOffset + prior_offset;
    return job;
  endfunction

  function automatic void check_prior_bursts(job_c job);
    if (job.soft_input && !job.killed && job.prior_bursts.size() != 0)
      fail($sformatf("job %0d: %0d prior bursts never read", job.id, job.prior_bursts.size()));
  endfunction

  task automatic wait_soft(string name, job_c a, job_c b = null, job_c c = null);
    job_c list[$];
    list = '{a};
    if (b != null) list.push_back(b);
    if (c != null) list.push_back(c);
    wait_done(name);
    foreach (list[i]) check_prior_bursts(list[i]);
  endtask

  task automatic soft_scenarios();
    job_c a;
    job_c b;
    job_c c;
    longint unsigned header;

    // one user, and the build's user count with a partial last group
    a = new_soft_job(1, 1'b0, 3, 12, 4);
    start_job(a);
    wait_soft("soft input, one user", a);
    a = new_soft_job(Users, 1'b1, 3, 4, 5);
    start_job(a);
    wait_soft("soft input, every user, partial last group", a);

    // a prior block across a 4 KB boundary: block (0, 1) starts 256 bytes below a page
    prior_crossings = 0;
    a = new_soft_job(Users, 1'b0, 3, 16, 2, PageBytes - 128 - Users * 128 - 256);
    start_job(a);
    wait_soft("prior block across 4 KB", a);
    if (prior_crossings == 0) fail("no prior block crossed a 4 KB boundary");

    // soft-input and plain jobs back to back
    a = new_soft_job(scaled(6), 1'b0, 2, 8, 3);
    b = new_job(scaled(9), 1'b1, 2, 16, 4);
    c = new_soft_job(scaled(13), 1'b1, 2, 12, 3);
    give_sets(c, 13'h0004);
    start_next(a, b, c);
    wait_soft("soft and plain back to back", a, b, c);

    // read error on a prior block while the next job prefetches
    set_memory(40, 8, 16, 40, 90, 10, 60);
    a = new_soft_job(Users, 1'b0, 4, 16, 6);
    b = new_soft_job(scaled(5), 1'b1, 2, 16, 3);
    a.has_err = 1'b1;
    err_addr[a.prior_base + 128 + longint'((2 * a.groups + 1) * a.users + 1) * 128] = 1'b1;
    start_next(a, b);
    wait_soft("read error on a prior block", a, b);
    if (!a.killed || a.err_pulses != 1) fail("errored job was not killed by its prior read error");
    if (a.y_seen == a.total_y) fail("Y stream did not stop at the prior read error");
    if (b.killed || b.y_seen != b.total_y || b.exp_h.size() != 0)
      fail("next job was not read cleanly");

    // prior headers: one beat in every build, with an error as a descriptor beat has
    set_memory(40, 8, 16, 80, 90, 5, 40);
    header = DescWindow + 64'h3000 + 64'h80;
    err_addr[header + 64'h100] = 1'b1;
    a = new_soft_job(scaled(4), 1'b0, 2, 16, 2);
    fork
      start_job(a);
      begin
        header_fetch(header);
        @(posedge clk);
        desc_fetch(DescWindow + 64'h4000);
        @(posedge clk);
        header_fetch(header + 64'h100);
      end
    join
    wait_soft("prior headers", a);
    if (header_done != 2) fail($sformatf("%0d of 2 header reads returned", header_done));
    if (desc_done != 1) fail($sformatf("%0d of 1 descriptor reads returned", desc_done));

    // random jobs, half of them with soft input
    random_memory();
    for (int i = 0; i < 12; i++) begin
      a = random_job();
      random_sets(a);
      if ($urandom_range(1) == 0) begin
        a.soft_input = 1'b1;
        a.prior_base = (64'(a.id + 1) << WindowBits) + PriorOffset + 128 * longint'($urandom_range(64));
      end
      start_job(a);
      repeat ($urandom_range(40)) @(posedge clk);
    end
    wait_done("random jobs with soft input");
    $display("soft input: %0d prior blocks across 4 KB, %0d header reads", prior_crossings,
             header_done);
  endtask
