  localparam int YRingWords = StagingWords;
  localparam int HRingWords = HStagingWords;
  localparam int CreditStart = int'(Cfg.llr_queue_entries);
  localparam int TimeoutCycles = 30000;
  localparam int FrameBeats = Antennas;
  localparam int SamplesPerWord = RdDataWidth / 32;
  localparam int MaxCreditPerCycle = (1 << UserCntWidth) - 1;
  localparam int KillSlack = 3;

  typedef struct {
    int slot;
    int groups;
    int last_lanes;
    int nsym;
    int users;
    int columns;
    bit stride15;
    bit beamspace;
    int kill_after;
    int err_seg;
    bit prefetch_next;
  } job_t;

  typedef struct {
    int        job;
    seg_kind_e kind;
    int        group;
    int        index;
    bit        err;
    int        base;
    int        beats;
    longint    accept_time;
  } seg_rec_t;

  logic   clk;
  logic   rst_n;
  longint cycle;

  `include "staging_signals.svh"
  logic [Bpus-1:0] bpu_done;
  bpu_halves_t [Bpus-1:0] half_ready;
  logic llr_credit_valid;
  logic [UserCntWidth-1:0] llr_credit;
  lane_beat_t lane;
  mx_beat_t mx;
  logic [Slots-1:0] busy;
  logic act;

  lup_lane_feeder #(
    .Cfg(Cfg)
  ) dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .job_ctx_i         (job_ctx),
    .job_start_i       (job_start),
    .kill_i            (kill),
    .stg_wr_valid_i    (stg_wr_valid),
    .stg_wr_addr_i     (stg_wr_addr),
    .stg_wr_data_i     (stg_wr_data),
    .stg_wr_ring_i     (stg_wr_ring),
    .stg_free_valid_o  (stg_free_valid),
    .stg_free_words_o  (stg_free_words),
    .hstg_free_valid_o (hstg_free_valid),
    .hstg_free_words_o (hstg_free_words),
    .seg_valid_i       (seg_valid),
    .seg_ready_o       (seg_ready),
    .seg_i             (seg),
    .hseg_valid_i      (hseg_valid),
    .hseg_ready_o      (hseg_ready),
    .hseg_i            (hseg),
    .bpu_done_i        (bpu_done),
    .half_ready_i      (half_ready),
    .llr_credit_valid_i(llr_credit_valid),
    .llr_credit_i      (llr_credit),
    .lane_o            (lane),
    .mx_o              (mx),
    .busy_o            (busy),
    .act_o             (act)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // scenario state
  job_t       jobs          [    $];
  seg_rec_t   segs          [    $];
  int         stream        [    $];
  int         y_expect      [    $];
  int         y_push_q      [    $];
  longint     kill_time     [int];
  bit         job_started   [int];
  bit         job_ended     [int];
  int         unpushed      [int];
  int         slot_job      [Slots];
  int         errors;
  int         frames_seen;
  int         tokens_seen;
  int         y_drops_seen;
  int         back_to_back;
  bit         writer_done;

  // lane frame in progress
  int         lane_id;
  int         lane_beat;
  frame_tag_t lane_tag;
  longint     lane_last_eof;
  int         lane_last_id;
  longint     lane_last_sof;

  // staged data patterns
  function automatic logic [31:0] pattern(int id, int word, int sample);
    logic [31:0] x;
    x = 32'(id) * 32'h9e37_79b1 ^ 32'(word * SamplesPerWord + sample) * 32'h85eb_ca6b;
    x = x ^ (x >> 15);
    x = x * 32'h2c1b_3c6d;
    x = x ^ (x >> 12);
    return x;
  endfunction

  function automatic logic [RdDataWidth-1:0] word_data(int id, int word);
    logic [RdDataWidth-1:0] data;
    for (int b = 0; b < SamplesPerWord; b++) begin
      data[32*b+:32] = pattern(id, word, b);
    end
    return data;
  endfunction

  function automatic int group_lanes(int j, int g);
    return (g == jobs[j].groups - 1) ? jobs[j].last_lanes : Lanes;
  endfunction

  // basepoint unit k serves lane 5k, stride 15 uses units 0 and 3 only
  function automatic bit unit_serves(int j, int g, int k);
    if (jobs[j].stride15 && k != 0 && k != Bpus - 1) return 1'b0;
    return 5 * k < group_lanes(j, g);
  endfunction

  // segment streams in read DMA order
  function automatic void add_seg(int j, seg_kind_e kind, int g, int index);
    seg_rec_t s;
    s = '{
        job: j,
        kind: kind,
        group: g,
        index: index,
        err: 1'b0,
        base: 0,
        beats: 0,
        accept_time: 0
    };
    if (kind == SegY) s.beats = 2 * group_lanes(j, g);
    else if (kind == SegH) s.beats = h_seg_beats(j, g, index);
    segs.push_back(s);
    stream.push_back(segs.size() - 1);
  endfunction

  function automatic void build_stream();
    for (int j = 0; j < jobs.size(); j++) begin
      if (j == 0 || !jobs[j-1].prefetch_next) add_h(j, 0);
      for (int g = 0; g < jobs[j].groups; g++) begin
        if (g + 1 < jobs[j].groups) add_h(j, g + 1);
        else if (jobs[j].prefetch_next && j + 1 < jobs.size()) add_h(j + 1, 0);
        for (int s = 0; s < jobs[j].nsym; s++) add_seg(j, SegY, g, s);
      end
      add_seg(j, SegEoj, 0, 0);
    end
  endfunction

  function automatic bit job_killed(int j);
    return kill_time.exists(j);
  endfunction

  function automatic bit droppable(int id);
    return segs[id].kind != SegEoj && (segs[id].err || job_killed(segs[id].job));
  endfunction

  // read DMA model: reserve in the segment's ring, write one word a cycle at most, then push
  int     y_alloc;
  int     y_free;
  int     h_alloc;
  int     h_free;
  longint y_freed_total;
  longint y_alloc_total;
  longint h_freed_total;
  longint h_alloc_total;
  int     write_gap_pct;
  int     push_gap_pct;

  function automatic bit slot_free(int s);
    int j;
    j = slot_job[s];
    return job_ended.exists(j) && !busy[s] && unpushed[j] == 0;
  endfunction

  task automatic start_job(int j);
    int s;
    s = jobs[j].slot;
    // the slot is freed once neither the read DMA nor the feeder holds a segment of its job
    while (slot_job[s] >= 0 && !slot_free(s)) @(negedge clk);
    kill[s] = 1'b0;
    job_ctx[s] = '0;
    job_ctx[s].valid = 1'b1;
    job_ctx[s].groups = group_t'(jobs[j].groups);
    job_ctx[s].nsym = SymWidth'(jobs[j].nsym);
    job_ctx[s].users = UserCntWidth'(jobs[j].users);
    job_ctx[s].columns = UserCntWidth'(jobs[j].columns);
    job_ctx[s].stride15 = jobs[j].stride15;
    job_ctx[s].beamspace = jobs[j].beamspace;
    job_ctx[s].nsc = NscWidth'(16 * (jobs[j].groups - 1) + jobs[j].last_lanes);
    for (int l = 0; l < Lanes; l++) job_ctx[s].last_mask[l] = l < jobs[j].last_lanes;
    job_start = '{valid: 1'b1, slot: slot_t'(s)};
    @(negedge clk);
    job_start = '0;
    slot_job[s] = j;
    job_started[j] = 1'b1;
  endtask

  task automatic write_segment(int id);
    bit h_ring;
    h_ring = Cfg.matrix_port && segs[id].kind == SegH;
    if (h_ring) begin
      while (h_free < segs[id].beats) @(negedge clk);
      h_free -= segs[id].beats;
      h_alloc_total += segs[id].beats;
      segs[id].base = h_alloc;
    end else begin
      while (y_free < segs[id].beats) @(negedge clk);
      y_free -= segs[id].beats;
      y_alloc_total += segs[id].beats;
      segs[id].base = y_alloc;
    end
    for (int w = 0; w < segs[id].beats; w++) begin
      while ($urandom_range(99) < write_gap_pct) @(negedge clk);
      stg_wr_valid = 1'b1;
      stg_wr_ring  = h_ring;
      stg_wr_data  = word_data(id, w);
      if (h_ring) begin
        // the bits above the H ring's address are not used, so drive them with noise
        stg_wr_addr = StgAddrWidth'(h_alloc) | (StgAddrWidth'($urandom_range(1)) << HStgAddrWidth);
        h_alloc = (h_alloc + 1) % HRingWords;
      end else begin
        stg_wr_addr = StgAddrWidth'(y_alloc);
        y_alloc = (y_alloc + 1) % YRingWords;
      end
      @(negedge clk);
      stg_wr_valid = 1'b0;
      if (Cfg.matrix_port) stg_wr_ring = 1'($urandom_range(1));
    end
  endtask

  task automatic writer();
    int pushed[int];
    int after_kill[int];
    foreach (stream[i]) begin
      int id;
      int j;
      id = stream[i];
      j  = segs[id].job;
      if (!job_started.exists(j)) start_job(j);
      if (!pushed.exists(j)) pushed[j] = 0;
      if (segs[id].kind != SegEoj) begin
        if (jobs[j].kill_after >= 0 && pushed[j] == jobs[j].kill_after && !job_killed(j)) begin
          kill[jobs[j].slot] = 1'b1;
          kill_time[j] = cycle;
          after_kill[j] = 0;
        end
        // after a kill the read DMA still delivers what it had in flight, then stops
        if (job_killed(j)) begin
          if (after_kill[j] >= 2) continue;
          after_kill[j]++;
        end
        if (pushed[j] == jobs[j].err_seg) segs[id].err = 1'b1;
        pushed[j]++;
      end
      if (!unpushed.exists(j)) unpushed[j] = 0;
      unpushed[j]++;
      write_segment(id);
      queue_segment(id);
      // a read error kills its job once the errored segment is on its way
      if (segs[id].err && !job_killed(j)) begin
        kill[jobs[j].slot] = 1'b1;
        kill_time[j] = cycle;
        after_kill[j] = 0;
      end
    end
    writer_done = 1'b1;
  endtask

  function automatic seg_t seg_of(int id);
    seg_t s;
    s       = '0;
    s.kind  = segs[id].kind;
    s.slot  = slot_t'(jobs[segs[id].job].slot);
    s.group = group_t'(segs[id].group);
    s.index = SymWidth'(segs[id].index);
    s.err   = segs[id].err;
    s.base  = StgAddrWidth'(segs[id].base);
    s.beats = SegBeatsWidth'(segs[id].beats);
    return s;
  endfunction

  task automatic y_pusher();
    forever begin
      int id;
      while (y_push_q.size() == 0) @(negedge clk);
      id = y_push_q.pop_front();
      while ($urandom_range(99) < push_gap_pct) @(negedge clk);
      seg_valid = 1'b1;
      seg = seg_of(id);
      // ready depends on registered state only, so its value at the negedge holds to the edge
      while (!seg_ready) @(negedge clk);
      @(negedge clk);
      segs[id].accept_time = cycle;
      unpushed[segs[id].job]--;
      seg_valid = 1'b0;
      seg = '0;
    end
  endtask

  // ring words returned by the feeder
  always @(negedge clk) begin
    if (rst_n && stg_free_valid) begin
      y_free += int'(stg_free_words);
      y_freed_total += longint'(stg_free_words);
      if (y_freed_total > y_alloc_total) begin
        $error("feeder freed %0d Y ring words but only %0d were reserved", y_freed_total,
               y_alloc_total);
        errors++;
      end
    end
    if (rst_n && hstg_free_valid) begin
      h_free += int'(hstg_free_words);
      h_freed_total += longint'(hstg_free_words);
      if (h_freed_total > h_alloc_total) begin
        $error("feeder freed %0d H ring words but only %0d were reserved", h_freed_total,
               h_alloc_total);
        errors++;
      end
    end
  end

  // basepoint units and matrix halves
  bit     unit_busy      [Bpus];
  longint unit_done_due  [Bpus];
  int     unit_slot      [Bpus];
  int     unit_group     [Bpus];
  longint unit_free_since[Bpus];
  bit     half_valid     [Bpus] [2];
  int     half_slot      [Bpus] [2];
  int     half_group     [Bpus] [2];
  longint half_since     [Bpus] [2];

  always_comb begin
    for (int k = 0; k < Bpus; k++) begin
      for (int h = 0; h < 2; h++) begin
        half_ready[k][h].valid = half_valid[k][h];
        half_ready[k][h].slot  = slot_t'(half_slot[k][h]);
        half_ready[k][h].group = group_t'(half_group[k][h]);
      end
    end
  end

  function automatic void release_halves(int slot, int group, bit whole_slot);
    for (int k = 0; k < Bpus; k++) begin
      for (int h = 0; h < 2; h++) begin
        if (half_valid[k][h] && half_slot[k][h] == slot && (whole_slot || half_group[k][h] == group))
        begin
          half_valid[k][h] = 1'b0;
        end
      end
    end
  endfunction

  function automatic bit half_ready_for(int k, int slot, int group, longint limit);
    for (int h = 0; h < 2; h++) begin
      if (half_valid[k][h] && half_slot[k][h] == slot && half_group[k][h] == group &&
          half_since[k][h] <= limit) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // a unit pulses done once its terms are out, which needs a free half
  always @(negedge clk) begin
    bpu_done = '0;
    if (rst_n) begin
      for (int s = 0; s < Slots; s++) begin
        if (kill[s]) release_halves(s, 0, 1'b1);
      end
      for (int k = 0; k < Bpus; k++) begin
        if (unit_busy[k] && cycle >= unit_done_due[k]) begin
          for (int h = 0; h < 2; h++) begin
            if (unit_busy[k] && !half_valid[k][h]) begin
              half_valid[k][h] = 1'b1;
              half_slot[k][h] = unit_slot[k];
              half_group[k][h] = unit_group[k];
              half_since[k][h] = cycle;
              unit_busy[k] = 1'b0;
              unit_free_since[k] = cycle;
              bpu_done[k] = 1'b1;
            end
          end
        end
      end
    end
  end

  // LLR queue credit, returned after a random delay
  longint credit_due         [$];
  int     credit_outstanding;
  int     credit_hist        [longint];
  int     credit_delay_min;
  int     credit_delay_max;

  function automatic void take_credit(int n);
    for (int i = 0; i < n; i++) begin
      credit_due.push_back(cycle + longint'($urandom_range(credit_delay_max, credit_delay_min)));
    end
    credit_outstanding += n;
    if (credit_outstanding > CreditStart) begin
      $error("LLR queue overrun: %0d entries outstanding", credit_outstanding);
      errors++;
    end
  endfunction

  always @(negedge clk) begin
    int n;
    llr_credit_valid = 1'b0;
    llr_credit = '0;
    if (rst_n) begin
      n = 0;
      for (int i = credit_due.size() - 1; i >= 0; i--) begin
        if (credit_due[i] <= cycle && n < MaxCreditPerCycle) begin
          credit_due.delete(i);
          n++;
        end
      end
      if (n > 0) begin
        llr_credit_valid = 1'b1;
        llr_credit = UserCntWidth'(n);
        credit_outstanding -= n;
      end
      credit_hist[cycle] = CreditStart - credit_outstanding;
    end
  end

  // beamspace jobs only in a build with the FFT
  function automatic void add_job(int slot, int groups, int last_lanes, int nsym, int users,
                                  bit stride15, int kill_after, int err_seg, bit prefetch_next,
                                  int interference = 0);
    jobs.push_back('{slot: slot, groups: groups, last_lanes: last_lanes, nsym: nsym,
                   users: users, columns: users + interference, stride15: stride15,
                   beamspace: Cfg.has_fft ? 1'($urandom_range(1)) : 1'b0, kill_after: kill_after,
                   err_seg: err_seg, prefetch_next: prefetch_next});
  endfunction

  function automatic void random_jobs(int count);
    for (int i = 0; i < count; i++) begin
      int groups;
      int nsym;
      int kill_after;
      int err_seg;
      groups = $urandom_range(4, 1);
      nsym = $urandom_range(13, 1);
      kill_after = ($urandom_range(9) == 0) ? $urandom_range(groups * (nsym + HSegsPerGroup)) : -1;
      err_seg = ($urandom_range(4) == 0) ? $urandom_range(groups * (nsym + HSegsPerGroup)) : -1;
      add_job(jobs.size() % Slots, groups, 4 * $urandom_range(4, 1), nsym, $urandom_range(Users, 1),
              1'($urandom_range(1)), kill_after, err_seg, 1'($urandom_range(1)));
    end
  endfunction

  // jobs whose H segments carry interference vectors behind the users' channel estimates: U + K
  // at the build's user count, below it, with a read error and with a kill, then random ones
  function automatic void irc_jobs(int count);
    add_job(jobs.size() % Slots, 3, 16, 3, Users - 2, 1'b0, -1, -1, 1'b1, 2);
    add_job(jobs.size() % Slots, 2, 12, 2, 1, 1'b1, -1, -1, 1'b1, Users - 1);
    add_job(jobs.size() % Slots, 2, 8, 4, 3, 1'b0, -1, 2, 1'b0, 1);
    add_job(jobs.size() % Slots, 2, 16, 2, Users / 2, 1'b0, 3, -1, 1'b1, Users / 2);
    add_job(jobs.size() % Slots, 1, 16, 5, Users, 1'b0, -1, -1, 1'b1, 0);
    for (int i = 0; i < count; i++) begin
      int users;
      int groups;
      int nsym;
      users = $urandom_range(Users, 1);
      groups = $urandom_range(4, 1);
      nsym = $urandom_range(13, 1);
      add_job(jobs.size() % Slots, groups, 4 * $urandom_range(4, 1), nsym, users,
              1'($urandom_range(1)), -1, -1, 1'($urandom_range(1)),
              $urandom_range(Users - users));
    end
  endfunction

  function automatic void init_bench();
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    job_ctx = '0;
    job_start = '0;
    kill = '0;
    stg_wr_valid = 1'b0;
    stg_wr_addr = '0;
    stg_wr_data = '0;
    stg_wr_ring = 1'b0;
    seg_valid = 1'b0;
    seg = '0;
    hseg_valid = 1'b0;
    hseg = '0;
    bpu_done = '0;
    llr_credit_valid = 1'b0;
    llr_credit = '0;
    y_alloc = 0;
    y_free = YRingWords;
    h_alloc = 0;
    h_free = HRingWords;
    y_freed_total = 0;
    y_alloc_total = 0;
    h_freed_total = 0;
    h_alloc_total = 0;
    credit_outstanding = 0;
    writer_done = 1'b0;
    lane_id = -1;
    lane_beat = 0;
    lane_last_id = -1;
    lane_last_eof = 0;
    lane_last_sof = 0;
    for (int s = 0; s < Slots; s++) slot_job[s] = -1;
    for (int k = 0; k < Bpus; k++) begin
      unit_busy[k] = 1'b0;
      unit_free_since[k] = 0;
      for (int h = 0; h < 2; h++) begin
        half_valid[k][h] = 1'b0;
        half_slot[k][h]  = 0;
        half_group[k][h] = 0;
      end
    end
    write_gap_pct = 20;
    push_gap_pct = 10;
    credit_delay_min = 40;
    credit_delay_max = 400;
  endfunction

  // sample b of the vector that starts at staging word 2v of segment id
  function automatic cplx16_t staged_sample(int id, int v, int b);
    logic [31:0] x;
    cplx16_t sample;
    x = pattern(id, 2 * v + b / SamplesPerWord, b % SamplesPerWord);
    sample.re = x[15:0];
    sample.im = x[31:16];
    return sample;
  endfunction

  function automatic bit unit_could_take(int k, longint decision);
    return !unit_busy[k] && unit_free_since[k] <= decision - 2;
  endfunction

  function automatic bit y_could_issue(int id, longint decision);
    int j;
    bit ready;
    j = segs[id].job;
    ready = credit_hist.exists(decision - 2) && credit_hist[decision-2] >= jobs[j].users;
    for (int k = 0; k < Bpus; k++) begin
      if (unit_serves(j, segs[id].group, k)) begin
        ready &= half_ready_for(k, jobs[j].slot, segs[id].group, decision - 2);
      end
    end
    return ready;
  endfunction

  function automatic void issue_y(int id);
    int j;
    j = segs[id].job;
    for (int k = 0; k < Bpus; k++) begin
      if (unit_serves(
              j, segs[id].group, k
          ) && !half_ready_for(
              k, jobs[j].slot, segs[id].group, cycle
          )) begin
        $error("Y frame of group %0d issued without the matrix of unit %0d", segs[id].group, k);
        errors++;
      end
    end
    take_credit(jobs[j].users);
  endfunction

  function automatic void issue_h(int k, int j, int group, longint latency);
    if (unit_busy[k]) begin
      $error("H frame issued to busy basepoint unit %0d", k);
      errors++;
    end
    unit_busy[k] = 1'b1;
    unit_done_due[k] = cycle + latency;
    unit_slot[k] = jobs[j].slot;
    unit_group[k] = group;
  endfunction

  // an idle cycle between lane frames is only allowed when some issue condition was missing
  task automatic check_lane_gap(int id, longint sof);
    longint decision;
    bit ready;
    decision = lane_last_eof - 1;
    ready = segs[id].accept_time <= lane_last_sof + 8 && lane_frame_ready(id, decision);
    if (ready && sof != lane_last_eof + 1) begin
      $error("idle cycles before lane frame %0d: sof at %0d, previous eof at %0d", id, sof,
             lane_last_eof);
      errors++;
    end
    if (sof == lane_last_eof + 1) back_to_back++;
  endtask

  // the segment at the head of the lane order, for a stalled run
  function automatic void show_y_head(string label);
    seg_rec_t s;
    if (y_expect.size() == 0) return;
    s = segs[y_expect[0]];
    $display("%s: kind %0d job %0d slot %0d group %0d index %0d err %0d killed %0d", label,
             s.kind, s.job, jobs[s.job].slot, s.group, s.index, s.err, job_killed(s.job));
  endfunction

  // waits until the bench has drained, or stops the run after TimeoutCycles without progress
  task automatic run_to_end();
    longint idle_since = cycle;
    int last_progress = 0;
    while (!drained()) begin
      @(negedge clk);
      if (progress() != last_progress) begin
        last_progress = progress();
        idle_since = cycle;
      end
      if (cycle - idle_since > TimeoutCycles) begin
        report_stall();
        errors++;
        dump_units();
        break;
      end
    end
    repeat (20) @(negedge clk);
  endtask

  // pop expected items that the feeder may drop until the observed item is found
  function automatic int match_lane(bit is_token, frame_tag_t tag, int token_slot,
                                    output bit skipped);
    skipped = 1'b0;
    while (y_expect.size() > 0) begin
      int id;
      id = y_expect[0];
      if (!is_token && lane_candidate(id) && expected_tag(id) == tag) begin
        void'(y_expect.pop_front());
        return id;
      end
      if (is_token && segs[id].kind == SegEoj && jobs[segs[id].job].slot == token_slot) begin
        void'(y_expect.pop_front());
        return id;
      end
      if (!droppable(id)) return -1;
      void'(y_expect.pop_front());
      skipped = 1'b1;
      y_drops_seen++;
    end
    return -1;
  endfunction

  // lane monitor
  always @(negedge clk) begin
    if (rst_n) begin
      if (lane.eoj) begin
        bit skipped;
        int id;
        id = match_lane(1'b1, '0, int'(lane.eoj_slot), skipped);
        if (id < 0) begin
          $error("unexpected end-of-job token for slot %0d", lane.eoj_slot);
          errors++;
        end else begin
          job_ended[segs[id].job] = 1'b1;
          release_halves(int'(lane.eoj_slot), 0, 1'b1);
          take_credit(1);
          tokens_seen++;
        end
        lane_last_id = -1;
      end

      if (lane.valid) begin
        if (lane.sof) begin
          bit skipped;
          if (lane_beat != 0) begin
            $error("lane frame started after %0d beats of the previous one", lane_beat);
            errors++;
          end
          lane_tag = lane.tag;
          lane_id  = match_lane(1'b0, lane.tag, 0, skipped);
          if (lane_id < 0) begin
            $error("unexpected lane frame: kind %0d slot %0d group %0d index %0d mask %h",
                   lane.tag.kind, lane.tag.slot, lane.tag.group, lane.tag.index,
                   lane.tag.lane_mask);
            errors++;
          end else begin
            int j;
            j = segs[lane_id].job;
            frames_seen++;
            if (job_killed(j) && cycle > kill_time[j] + KillSlack) begin
              $error("lane frame of killed job %0d issued %0d cycles after the kill", j,
                     cycle - kill_time[j]);
              errors++;
            end
            if (lane_last_id >= 0 && !skipped) check_lane_gap(lane_id, cycle);
            lane_frame_issued(lane_id);
            lane_last_sof = cycle;
          end
        end else if (lane_beat == 0) begin
          $error("lane frame without sof");
          errors++;
        end

        if (lane.tag != lane_tag) begin
          $error("tag changed inside a lane frame at beat %0d", lane_beat);
          errors++;
        end
        if (lane.sof != (lane_beat == 0) || lane.eof != (lane_beat == FrameBeats - 1)) begin
          $error("sof or eof misplaced at beat %0d of a lane frame", lane_beat);
          errors++;
        end

        if (lane_id >= 0) begin
          for (int l = 0; l < Lanes; l++) begin
            cplx16_t exp_data;
            exp_data = lane_tag.lane_mask[l] ?
                staged_sample(lane_id, lane_vector(lane_id, l), lane_beat) : '0;
            if (lane.data[l] !== exp_data) begin
              $error("lane frame %0d lane %0d antenna %0d: got %h expected %h", lane_id, l,
                     lane_beat, lane.data[l], exp_data);
              errors++;
            end
          end
        end

        lane_beat++;
        if (lane.eof) begin
          if (lane_id >= 0 && segs[lane_id].kind == SegY && lane_tag.last) begin
            release_halves(jobs[segs[lane_id].job].slot, segs[lane_id].group, 1'b0);
          end
          lane_beat = 0;
          lane_last_eof = cycle;
          lane_last_id = lane_id;
        end
      end else if (lane_beat != 0) begin
        $error("lane frame interrupted after %0d beats", lane_beat);
        errors++;
        lane_beat = 0;
      end
    end
  end

  task automatic release_reset();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  function automatic void dump_units();
    $display("credit outstanding %0d, busy %b, kill %b", credit_outstanding, busy, kill);
    for (int k = 0; k < Bpus; k++) begin
      $display("unit %0d busy %0d: halves %0d(%0d,%0d) %0d(%0d,%0d)", k, unit_busy[k],
               half_valid[k][0], half_slot[k][0], half_group[k][0], half_valid[k][1],
               half_slot[k][1], half_group[k][1]);
    end
  endfunction

  function automatic void check_tokens();
    if (tokens_seen != jobs.size()) begin
      $error("%0d end-of-job tokens for %0d jobs", tokens_seen, jobs.size());
      errors++;
    end
  endfunction

  function automatic void report();
    if (errors != 0) begin
      $error("FAIL: %0d errors", errors);
    end else begin
      $display("TEST PASSED");
    end
  endfunction

  function automatic void prepare_jobs(int random_count);
    directed_jobs();
    random_jobs(random_count);
    irc_jobs(random_count / 2);
    jobs[jobs.size()-1].prefetch_next = 1'b0;
    build_stream();
  endfunction
