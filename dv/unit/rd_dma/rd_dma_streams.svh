  class job_c extends job_base_c;
    longint first_h_cycle;
    longint last_y_cycle;
    bit err_hit[2];
    int total_h;
    int total_y;
    int max_h_set;
    int h_seen;
    int y_seen;
    longint h_first[int];
    longint y_last[int];
    exp_seg_t exp_h[$];
    exp_seg_t exp_y[$];

    // basepoints of the job, every group's lanes 0, 5, 10 and 15 at stride 5 and lanes 0 and
    // 15 at stride 15, as far as its valid lanes reach
    function int group_basepoints(int g);
      int lanes = (g == groups - 1) ? last_lanes : 16;
      int count = 0;
      if (stride15) begin
        count = (lanes > 15) ? 2 : 1;
      end else begin
        for (int lane = 0; lane < lanes; lane += 5) count++;
      end
      return count;
    endfunction

    function int basepoints();
      int count = 0;
      for (int g = 0; g < groups; g++) count += group_basepoints(g);
      return count;
    endfunction

    // channel set of a data symbol: the starts at or below it, less one
    function int set_of(int symbol);
      int d = -1;
      for (int s = 0; s <= symbol; s++) if (set_starts[s]) d++;
      return d;
    endfunction

    // expectations from the memory layout: set d, basepoint p and column c at
    // h_base + ((d * P + p) * C + c) * 256
    function void build();
      int p;
      int total_p;
      exp_h.delete();
      exp_y.delete();
      total_p = basepoints();
      p = 0;
      for (int g = 0; g < groups; g++) begin
        int lanes = (g == groups - 1) ? last_lanes : 16;
        int seg_bps[$];
        int seg_index[$];
        h_shape(stride15, group_basepoints(g), seg_bps, seg_index);
        for (int d = 0; d < sets; d++) begin
          int q = p;
          foreach (seg_bps[i]) begin
            exp_seg_t e;
            e.kind  = KindH;
            e.group = g;
            e.set   = d;
            e.index = seg_index[i];
            e.beats = 2 * columns * seg_bps[i];
            e.addr  = h_base + longint'((d * total_p + q) * columns) * VectorBytes;
            e.prior_addr = 0;
            e.prior_beats = 0;
            exp_h.push_back(e);
            q += seg_bps[i];
          end
        end
        p += group_basepoints(g);
        for (int s = 0; s < nsym; s++) begin
          exp_seg_t e;
          e.kind  = KindY;
          e.group = g;
          e.set   = set_of(s);
          e.index = s;
          e.beats = 2 * lanes;
          e.addr  = y_base + longint'(s) * y_pitch + longint'(g * 16) * VectorBytes;
          e.prior_addr = 0;
          e.prior_beats = 0;
          // the prior block of symbol s and group g follows the Y words
          if (soft_input) begin
            e.prior_addr = prior_base + 128 + longint'((s * groups + g) * users) * 128;
            e.prior_beats = users;
            e.beats += users;
          end
          exp_y.push_back(e);
        end
      end
      total_h = exp_h.size();
      total_y = exp_y.size();
      begin
        exp_seg_t e;
        e = '{
            kind: KindEoj,
            group: 0,
            set: 0,
            index: 0,
            beats: 0,
            addr: 0,
            prior_addr: 0,
            prior_beats: 0
        };
        exp_y.push_back(e);
      end
    endfunction

    function int h_left();
      return exp_h.size();
    endfunction

    // a killed job's H stream stops short, and busy falls with the last H segment
    function bit busy_must_fall();
      return exp_h.size() == 0 && !killed;
    endfunction

    function string progress();
      return $sformatf("%0d H and %0d Y seen, %0d H and %0d Y left", h_seen, y_seen, exp_h.size(),
                       exp_y.size());
    endfunction
  endclass

  int hseg_ready_pct;
  bit y_hold;

  job_c order_y[$];
  job_c order_h[$];

  function automatic void queue_job(job_c job);
    order_y.push_back(job);
    order_h.push_back(job);
  endfunction

  function automatic void forget_jobs();
    order_h.delete();
  endfunction

  int both_waiting_cycles;
  int h_ahead_groups;
  int jobs_overlapped;

  // contention at the read port: an AR request waits while both streams of a running job still
  // have data to read
  function automatic bit both_streams_left();
    bit h_left = 1'b0;
    bit y_left = 1'b0;
    foreach (in_slot[i]) begin
      if (in_slot[i] != null && !in_slot[i].killed) begin
        h_left |= in_slot[i].exp_h.size() != 0;
        y_left |= in_slot[i].exp_y.size() > 1;
      end
    end
    return h_left && y_left;
  endfunction

  always @(posedge clk) begin
    if (rst_n && axi_req.ar_valid && !axi_rsp.ar_ready && both_streams_left())
      both_waiting_cycles++;
  end

  // staging rings and segment consumers
  logic [RdDataWidth-1:0] y_mem[StagingWords];
  logic [RdDataWidth-1:0] h_mem[HStagingWords];
  bit y_owned[];
  bit h_owned[];
  int y_held;
  int h_held;
  int y_peak;
  int h_peak;
  bit y_free_hold;
  bit h_free_hold;
  free_t y_free_q[$];
  free_t h_free_q[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_ready <= 1'b0;
      hseg_ready <= 1'b0;
      stg_free_valid <= 1'b0;
      stg_free_words <= '0;
      hstg_free_valid <= 1'b0;
      hstg_free_words <= '0;
      y_free_q.delete();
      h_free_q.delete();
      y_held = 0;
      h_held = 0;
      y_peak = 0;
      h_peak = 0;
      y_owned = new[StagingWords];
      h_owned = new[HStagingWords];
    end else begin
      if (stg_wr_valid) begin
        if (stg_wr_ring) begin
          if (32'(stg_wr_addr) >= HStagingWords) fail("H ring write beyond its size");
          else if (h_owned[stg_wr_addr])
            fail($sformatf("H word %0d written while held", stg_wr_addr));
          else h_mem[stg_wr_addr] = stg_wr_data;
        end else begin
          if (y_owned[stg_wr_addr]) fail($sformatf("Y word %0d written while held", stg_wr_addr));
          y_mem[stg_wr_addr] = stg_wr_data;
        end
        r_beats++;
      end

      if (hseg_valid && hseg_ready) take_h(hseg);
      if (seg_valid && seg_ready) take_y(seg);

      begin
        automatic int words = y_free_hold ? 0 : release_due(y_free_q, y_owned);
        y_held -= words;
        stg_free_valid <= words != 0;
        stg_free_words <= (StgAddrWidth + 1)'(words);
      end
      begin
        automatic int words = h_free_hold ? 0 : release_due(h_free_q, h_owned);
        h_held -= words;
        hstg_free_valid <= words != 0;
        hstg_free_words <= (HStgAddrWidth + 1)'(words);
      end

      seg_ready  <= !y_hold && $urandom_range(99) < seg_ready_pct;
      hseg_ready <= $urandom_range(99) < hseg_ready_pct;
    end
  end

  // address of beat b of a segment: its Y or H words, then its prior block
  function automatic longint unsigned beat_addr(exp_seg_t e, int b);
    int first = e.beats - e.prior_beats;
    if (b < first) return e.addr + longint'(b * BeatBytes);
    return e.prior_addr + longint'((b - first) * BeatBytes);
  endfunction

  int prior_crossings;

  // common checks of a data segment against its expectation
  function automatic void check_data(job_c job, seg_t s, exp_seg_t e, bit h_ring, string tag);
    int size = h_ring ? HStagingWords : StagingWords;
    bit hit = 1'b0;

    if (!seg_matches(s, e, tag)) return;
    if (h_ring && 32'(s.base) >= HStagingWords) fail({tag, ": base beyond the H ring"});

    if ((e.addr >> 12) != ((e.addr + longint'((e.beats - e.prior_beats) * BeatBytes) - 1) >> 12))
      crossing_segs++;
    if (e.prior_beats != 0 && (e.prior_addr >> 12) !=
        ((e.prior_addr + longint'(e.prior_beats * BeatBytes) - 1) >> 12))
      prior_crossings++;

    for (int b = 0; b < e.beats; b++) hit |= err_addr.exists(beat_addr(e, b));
    // once a stream has handed over an errored segment, the job's later
    // segments on that stream carry the flag as well
    if (s.err) begin
      if (!job.err_returned && !job.killed) fail({tag, ": error flag without a cause"});
    end else begin
      if (hit) fail({tag, ": errored beat in a segment without error flag"});
      if (job.err_hit[h_ring]) fail({tag, ": segment after a read error without error flag"});
      for (int b = 0; b < e.beats; b++) begin
        longint unsigned a = beat_addr(e, b);
        int w = (int'(s.base) + b) % size;
        logic [RdDataWidth-1:0] got = h_ring ? h_mem[w] : y_mem[w];
        if (got !== pattern(a))
          fail($sformatf("%s: staged word %0d holds the wrong data for %h", tag, b, a));
      end
    end
    if (hit) job.err_hit[h_ring] = 1'b1;

    for (int b = 0; b < e.beats; b++) begin
      int w = (int'(s.base) + b) % size;
      if (h_ring ? h_owned[w] : y_owned[w]) fail({tag, ": segment overlaps a held word"});
      if (h_ring) h_owned[w] = 1'b1;
      else y_owned[w] = 1'b1;
    end
    if (h_ring) h_held += e.beats;
    else y_held += e.beats;
    if (h_held > h_peak) h_peak = h_held;
    if (y_held > y_peak) y_peak = y_held;
    if (y_held > StagingWords || h_held > HStagingWords) fail({tag, ": ring over-reserved"});
    begin
      free_t f;
      f.due   = cycle + longint'($urandom_range(free_delay_max, free_delay_min));
      f.words = e.beats;
      f.base  = int'(s.base);
      if (h_ring) h_free_q.push_back(f);
      else y_free_q.push_back(f);
    end
  endfunction

  function automatic string seg_tag(string stream, seg_t s);
    return $sformatf("%s segment kind %0d slot %0d group %0d index %0d", stream, s.kind, s.slot,
                     s.group, s.index);
  endfunction

  // H segments whose first burst was addressed and that the lane feeder has not taken, by address
  localparam int unsigned HSegmentsAhead = 16;

  bit h_addressed[longint unsigned];
  int h_addressed_peak;

  function automatic void note_h_burst(longint unsigned addr);
    longint unsigned stale[$];
    foreach (h_addressed[a]) begin
      bit live = 1'b0;
      foreach (in_slot[s]) live |= in_slot[s] != null && in_slot[s].owns(a);
      if (!live) stale.push_back(a);
    end
    foreach (stale[i]) h_addressed.delete(stale[i]);

    foreach (in_slot[s]) begin
      if (in_slot[s] != null && in_slot[s].owns(addr)) begin
        foreach (in_slot[s].exp_h[i]) if (in_slot[s].exp_h[i].addr == addr) h_addressed[addr] = 1'b1;
      end
    end
    if (h_addressed.size() > HSegmentsAhead)
      fail($sformatf("%0d H segments addressed ahead of the lane feeder", h_addressed.size()));
    if (h_addressed.size() > h_addressed_peak) h_addressed_peak = h_addressed.size();
  endfunction

  // H stream: jobs in start order, every job's basepoints in frequency order
  function automatic void take_h(seg_t s);
    job_c job;
    exp_seg_t e;
    string tag = seg_tag("H", s);

    if (!busy[s.slot]) fail({tag, ": busy low while a segment is unpushed"});
    job = in_slot[s.slot];
    if (job == null) begin
      fail({tag, ": no job in that slot"});
      return;
    end
    if (s.kind != SegH) fail({tag, ": not an H segment"});

    // a job whose H segments are all out leaves the head of the H order
    while (order_h.size() > 0 && order_h[0] != job
           && (order_h[0].exp_h.size() == 0 || order_h[0].killed))
    void'(order_h.pop_front());
    if (order_h.size() == 0 || order_h[0] != job) begin
      fail({tag, ": H segment of a job out of order"});
      return;
    end
    if (job.exp_h.size() == 0) begin
      fail({tag, ": more H segments than expected"});
      return;
    end
    e = job.exp_h.pop_front();
    if (h_addressed.exists(e.addr)) h_addressed.delete(e.addr);
    if (!job.h_first.exists(e.group)) job.h_first[e.group] = cycle;
    if (e.set > job.max_h_set) job.max_h_set = e.set;
    job.h_seen++;
    job.last_seg_cycle = cycle;
    check_data(job, s, e, 1'b1, tag);
    if (job.exp_h.size() == 0) void'(order_h.pop_front());
  endfunction

  // Y stream: each job's Y segments, then its end-of-job marker
  function automatic void take_y(seg_t s);
    job_c job;
    exp_seg_t e;
    string tag = seg_tag("Y", s);

    if (!busy[s.slot]) fail({tag, ": busy low while a segment is unpushed"});
    job = in_slot[s.slot];
    if (job == null || order_y.size() == 0) begin
      fail({tag, ": no job in that slot"});
      return;
    end
    if (job != order_y[0]) begin
      fail({tag, ": Y segment of a job out of order"});
      return;
    end
    if (s.kind == SegH) begin
      fail({tag, ": H segment on the Y stream"});
      return;
    end

    if (s.kind == SegEoj) begin
      if (!job.killed && !(job.exp_y.size() == 1 && job.exp_y[0].kind == KindEoj))
        fail($sformatf("%s: end of job with %0d segments missing", tag, job.exp_y.size() - 1));
      if (s.beats != '0) fail({tag, ": end of job carries beats"});
      if (s.err) fail({tag, ": end of job carries an error flag"});
      job.exp_y.delete();
      job.eoj_seen = 1'b1;
      job.eoj_cycle = cycle;
      job.last_seg_cycle = cycle;
      void'(order_y.pop_front());
      if (order_y.size() > 0 && order_y[0].h_seen > 0) jobs_overlapped++;
      return;
    end

    if (job.exp_y.size() == 0 || job.exp_y[0].kind == KindEoj) begin
      fail({tag, ": more Y segments than expected"});
      return;
    end
    e = job.exp_y.pop_front();
    job.y_seen++;
    job.y_last[e.group] = cycle;
    if (e.index == job.nsym - 1 && e.group + 1 < job.groups && job.h_first.exists(
            e.group + 1
        ) && job.h_first[e.group+1] < cycle)
      h_ahead_groups++;
    if (e.index == 0 && e.group == job.groups - 1) partial_seen[job.stride15][e.beats/2] = 1;
    check_data(job, s, e, 1'b0, tag);
  endfunction

  `include "rd_dma_jobs.svh"
  `include "rd_dma_soft.svh"

  task automatic set_memory(int lat, int drop, int gap, int ready_pct, int h_ready_pct, int fmin,
                            int fmax);
    latency = lat;
    ar_drop_every = drop;
    r_gap_every = gap;
    seg_ready_pct = ready_pct;
    hseg_ready_pct = h_ready_pct;
    free_delay_min = fmin;
    free_delay_max = fmax;
  endtask

  task automatic random_memory();
    set_memory(int'($urandom_range(120, 10)), 8, 8, 70, int'($urandom_range(100, 30)), 1, 60);
  endtask

  // user counts of the 16-user scenarios, halved in the 8-user builds
  function automatic int scaled(int users);
    return (users * int'(Users) + 15) / 16;
  endfunction

  // the largest segment a ring can be asked for: an H frame of two basepoints or one basepoint
  // of C = Umax columns, and a Y segment of 16 lanes
  localparam int MaxHBeats = 2 * int'(Users) * (Cfg.matrix_port ? 1 : 2);
  localparam int MaxYBeats = 32;

  task automatic basic_scenarios();
    job_c a;
    job_c b;
    job_c c;

    // one job of Umax users, full groups, the H stream ahead of the Y stream
    a = new_job(Users, 1'b0, 3, 16, 4);
    start_job(a);
    wait_done("single job");

    // the H stream runs to the end of the job while the Y stream is held
    y_hold = 1'b1;
    a = new_job(Users, 1'b0, 3, 16, 4);
    start_job(a);
    repeat (1500) @(posedge clk);
    if (a.h_seen != a.total_h || a.y_seen != 0)
      fail($sformatf("%0d of %0d H and %0d Y segments while the Y stream is held", a.h_seen,
                     a.total_h, a.y_seen));
    y_hold = 1'b0;
    wait_done("Y stream held");

    // two jobs in flight, the second one's H walked during the first one's Y
    a = new_job(Users, 1'b1, 2, 12, 3);
    b = new_job(scaled(5), 1'b0, 2, 4, 2);
    start_next(a, b);
    wait_done("back to back");
    if (jobs_overlapped == 0) fail("the next job's H did not arrive before the end of a job");

    partial_groups();
    if (desc_done != 12) fail($sformatf("%0d of 12 descriptor fetches returned", desc_done));

    // 4 KB crossings in H and Y, and an error on a descriptor's last beat
    crossing_jobs(Users, scaled(11), (DescBeats - 1) * BeatBytes);
    if (crossing_segs < (Cfg.matrix_port ? 8 : 4)) fail($sformatf("only %0d segments crossed 4 KB", crossing_segs));
    if (desc_done != 13) fail("descriptor responses missing");

    // read error on an H burst of the first job, the second job in flight unaffected
    set_memory(40, 8, 16, 40, 90, 10, 60);
    a = new_job(Users, 1'b0, 4, 12, 6);
    b = new_job(scaled(9), 1'b1, 2, 16, 3);
    a.has_err = 1'b1;
    err_addr[a.h_base+longint'(5*a.columns)*VectorBytes+3*BeatBytes] = 1'b1;
    start_next(a, b);
    wait_done("read error on H");
    if (!a.killed || a.err_pulses != 1) fail("errored job was not killed by its H read error");
    if (a.exp_h.size() == 0) fail("H stream did not stop at the error");
    if (a.y_seen == a.total_y) fail("Y stream did not stop at the error");
    if (b.killed || b.exp_h.size() != 0) fail("next job was not read cleanly");

    // read error on a Y burst of the second job while the first one runs
    set_memory(40, 8, 16, 80, 90, 5, 40);
    a = new_job(scaled(8), 1'b1, 3, 16, 2);
    b = new_job(scaled(13), 1'b0, 3, 8, 8);
    c = new_job(1, 1'b0, 1, 4, 1);
    b.has_err = 1'b1;
    err_addr[b.y_base+b.y_pitch+64'h1000+64'h80] = 1'b1;
    start_next(a, b, c);
    wait_done("read error on Y");
    if (!b.killed || b.err_pulses != 1) fail("errored job was not killed by its Y read error");
    if (a.killed || c.killed) fail("a job without an error was killed");
    if (b.y_seen == b.total_y) fail("Y stream of the errored job was not cut short");

    // abort in the middle of a job, the next job unaffected
    set_memory(60, 8, 0, 60, 60, 20, 80);
    a = new_job(Users, 1'b0, 4, 16, 5);
    b = new_job(scaled(4), 1'b0, 2, 12, 2);
    abort_first(a, b, 500);
    if (a.y_seen == a.total_y) fail("abort did not cut the job short");

    // abort of the second job before its Y stream has begun
    set_memory(30, 0, 0, 30, 100, 60, 60);
    a = new_job(Users, 1'b0, 3, 16, 8);
    b = new_job(Users, 1'b0, 3, 16, 3);
    fork
      begin
        start_job(a);
        start_job(b);
      end
      begin
        while (b.h_seen == 0) @(posedge clk);
        abort_job(b);
      end
    join
    wait_done("abort of a job ahead");
    if (b.y_seen != 0) fail("aborted job read Y data");

    // abort right after the start, while the walk is ahead of the AR channel
    set_memory(200, 8, 0, 100, 100, 5, 10);
    a = new_job(1, 1'b1, 1, 4, 13);
    b = new_job(2, 1'b1, 1, 8, 2);
    fork
      begin
        start_job(a);
        start_job(b);
      end
      begin
        while (a.start_cycle == 0) @(posedge clk);
        repeat (4) @(posedge clk);
        ar_stall_until = cycle + 30;
        repeat (10) @(posedge clk);
        abort_job(a);
      end
    join
    wait_done("abort during an AR stall");
    if (!a.killed || a.y_seen == a.total_y) fail("abort did not cut the job short");

    // both streams against a stalled AR channel
    set_memory(60, 0, 0, 100, 100, 2, 10);
    both_waiting_cycles = 0;
    a = new_job(Users, 1'b0, 3, 16, 2);
    b = new_job(Users, 1'b1, 3, 16, 2);
    fork
      begin
        start_job(a);
        start_job(b);
      end
      begin
        repeat (200) @(posedge clk);
        ar_stall_until = cycle + 60;
      end
    join
    wait_done("H first");
    if (both_waiting_cycles == 0) fail("the read port never held both streams waiting");

    // throughput against a slow memory
    set_memory(200, 8, 0, 100, 100, 30, 30);
    a = new_job(Users, 1'b0, 6, 16, 13);
    begin
      longint beats0 = r_beats;
      longint t0 = cycle;
      real rate;
      start_job(a);
      while (!a.eoj_seen) @(posedge clk);
      rate = real'(r_beats - beats0) * real'(BeatBytes) / real'(cycle - t0);
      $display("throughput: %0d beats in %0d cycles, %0.1f bytes per cycle", r_beats - beats0,
               cycle - t0, rate);
      if (rate < 64.0) fail($sformatf("throughput %0.1f bytes per cycle is below 64", rate));
    end
    wait_done("throughput");

    random_jobs("random jobs", 12, 1'b0);
  endtask

  task automatic irc_scenarios();
    job_c a;
    job_c b;
    job_c c;

    // interference vectors behind the users' estimates, U + K at the build's user count and
    // below it, the column count changing from job to job
    set_memory(40, 8, 16, 80, 90, 5, 40);
    a = new_irc_job(scaled(12), Users - scaled(12), 1'b0, 3, 16, 3);
    b = new_irc_job(scaled(3), Users - scaled(3), 1'b1, 2, 12, 2);
    c = new_irc_job(scaled(6), 0, 1'b0, 2, 8, 2);
    start_next(a, b, c);
    wait_done("interference vectors");
    a = new_irc_job(1, Users - 1, 1'b0, 2, 4, 1);
    b = new_irc_job(scaled(9), 2, 1'b0, 2, 16, 2);
    start_next(a, b);
    wait_done("column counts changing between jobs");

    // read error on an interference vector while the second job is in flight
    set_memory(40, 8, 16, 40, 90, 10, 60);
    a = new_irc_job(scaled(10), scaled(6), 1'b0, 4, 12, 6);
    b = new_irc_job(scaled(5), scaled(3), 1'b1, 2, 16, 3);
    a.has_err = 1'b1;
    err_addr[a.h_base+longint'(5*a.columns+a.users+1)*VectorBytes+BeatBytes] = 1'b1;
    start_next(a, b);
    wait_done("read error on an interference vector");
    if (!a.killed || a.err_pulses != 1) fail("errored job was not killed by its H read error");
    if (a.exp_h.size() == 0) fail("H stream did not stop at the error");
    if (b.killed || b.exp_h.size() != 0) fail("next job was not read cleanly");
  endtask

  task automatic set_scenarios();
    job_c a;
    job_c b;
    job_c c;

    // every symbol a set start, at both strides, with a partial last group
    set_memory(40, 8, 16, 80, 90, 5, 40);
    a = new_job(Users, 1'b0, 3, 12, 13);
    b = new_job(Users, 1'b1, 3, 8, 13);
    give_sets(a, '1);
    give_sets(b, '1);
    start_next(a, b);
    wait_done("13 sets");
    if (a.max_h_set != 12 || b.max_h_set != 12) fail("13 sets did not reach the last set");

    // a single symbol holds one set whatever the starts, and the last set a single symbol
    a = new_job(scaled(12), 1'b0, 2, 16, 1);
    b = new_job(Users, 1'b1, 2, 16, 13);
    c = new_job(scaled(7), 1'b0, 3, 4, 6);
    give_sets(a, '1);
    give_sets(b, 13'h1011);
    give_sets(c, 13'h0029);
    start_next(a, b, c);
    wait_done("one symbol and a last set of one symbol");
    if (a.sets != 1 || b.sets != 3 || c.sets != 3) fail("set counts of the jobs");

    // interference vectors with several sets
    a = new_irc_job(scaled(10), scaled(5), 1'b1, 3, 12, 9);
    give_sets(a, 13'h0124);
    start_job(a);
    wait_done("interference vectors with sets");

    // an abort while the H segments of set 1 are in flight, the next job unaffected
    set_memory(80, 8, 0, 60, 100, 20, 60);
    a = new_job(Users, 1'b0, 4, 16, 6);
    b = new_job(scaled(6), 1'b1, 2, 12, 4);
    give_sets(a, 13'h0014);
    give_sets(b, 13'h0002);
    fork
      begin
        start_job(a);
        start_job(b);
      end
      begin
        while (a.max_h_set == 0) @(posedge clk);
        abort_job(a);
      end
    join
    wait_done("abort in a set's H segments");
    if (!a.killed || a.exp_h.size() == 0) fail("abort did not cut the H stream short");
    if (b.killed || b.exp_h.size() != 0 || b.y_seen != b.total_y)
      fail("next job was not read cleanly");

    // read error in the H segments of set 2 while the next job is in flight
    set_memory(40, 8, 16, 60, 90, 10, 60);
    a = new_job(Users, 1'b1, 3, 16, 8);
    b = new_job(scaled(4), 1'b0, 2, 8, 5);
    give_sets(a, 13'h0092);
    give_sets(b, 13'h0006);
    a.has_err = 1'b1;
    err_addr[a.h_base+longint'((2*a.basepoints()+2)*a.columns)*VectorBytes+BeatBytes] = 1'b1;
    start_next(a, b);
    wait_done("read error in set 2");
    if (!a.killed || a.err_pulses != 1) fail("errored job was not killed by its H read error");
    if (b.killed || b.exp_h.size() != 0) fail("next job was not read cleanly");

    // the H ring full while the Y stream goes on, then the Y ring full while H goes on
    set_memory(20, 0, 0, 100, 100, 2, 10);
    h_free_hold = 1'b1;
    a = new_job(Users, 1'b0, 4, 16, 13);
    give_sets(a, 13'h0421);
    start_job(a);
    repeat (600) @(posedge clk);
    if (h_peak <= int'(HStagingWords) - MaxHBeats)
      fail($sformatf("H ring held at most %0d words", h_peak));
    if (a.h_seen == a.total_h) fail("H stream did not wait for its ring");
    if (a.y_seen == 0) fail("Y stream did not run while the H ring was full");
    begin
      int h_before = a.h_seen;
      y_free_hold = 1'b1;
      h_free_hold = 1'b0;
      repeat (1000) @(posedge clk);
      if (y_peak <= int'(StagingWords) - MaxYBeats)
        fail($sformatf("Y ring held at most %0d words", y_peak));
      if (a.y_seen == a.total_y) fail("Y stream did not wait for its ring");
      if (a.h_seen == h_before) fail("H stream did not run while the Y ring was full");
    end
    y_free_hold = 1'b0;
    wait_done("rings full in turn");
    $display("ring peaks: H %0d of %0d words, Y %0d of %0d words", h_peak, HStagingWords, y_peak,
             StagingWords);

    random_jobs("random jobs with sets", 12, 1'b0);
  endtask

  // One user with a set at every symbol gives H segments of 2 or 4 words. While the lane feeder
  // takes none of them, the read DMA stops at its segment limit with most of the H ring free.
  task automatic small_h_segments();
    job_c a;
    int words;
    set_memory(20, 0, 0, 100, 0, 2, 10);
    a = new_job(1, 1'b0, 8, 16, 13);
    give_sets(a, '1);
    start_job(a);
    repeat (600) @(posedge clk);
    words = h_addressed.size() * a.exp_h[0].beats;
    if (h_addressed.size() != HSegmentsAhead)
      fail($sformatf("%0d small H segments addressed ahead of the lane feeder, not %0d",
                     h_addressed.size(), HSegmentsAhead));
    if (words >= int'(HStagingWords)) fail("small H segments filled the H ring");
    hseg_ready_pct = 100;
    wait_done("small H segments");
    $display("H segments ahead of the lane feeder: %0d with %0d of %0d H ring words, at most %0d in the run",
             HSegmentsAhead, words, HStagingWords, h_addressed_peak);
  endtask

  // scenarios
  initial begin
    init_bench();
    y_hold = 1'b0;
    y_free_hold = 1'b0;
    h_free_hold = 1'b0;
    set_memory(40, 8, 16, 80, 90, 5, 40);
    release_reset();
    if ($test$plusargs("exokay")) begin
      exokay_beats();
      finish_test();
    end
    if ($test$plusargs("soft")) begin
      soft_scenarios();
      finish_test();
    end

    basic_scenarios();
    irc_scenarios();
    set_scenarios();
    if ($test$plusargs("irc_random")) random_jobs("random jobs with interference vectors", 10, 1'b1);

    if (h_ahead_groups == 0) fail("H of the next group never arrived before the Y of the current");
    $display(
        "coverage: %0d crossing, %0d groups with H ahead, %0d overlapped jobs, %0d cycles with both streams waiting",
        crossing_segs, h_ahead_groups, jobs_overlapped, both_waiting_cycles);
    small_h_segments();
    finish_test();
  end
