  localparam int YRingWords = StagingWords;
  localparam int HRingWords = HStagingWords;
  localparam int CreditStart = int'(Cfg.llr_queue_entries);
  localparam int TimeoutCycles = 30000;
  localparam int FrameBeats = Antennas;
  localparam int SamplesPerWord = RdDataWidth / 32;
  localparam int MaxCreditPerCycle = (1 << UserCntWidth) - 1;
  localparam int KillSlack = 3;
  localparam int ActivityLead = 5;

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
    int set_starts;
    bit soft_input;
    logic [15:0][3:0] qm;
  } job_t;

  typedef struct {
    int        job;
    seg_kind_e kind;
    int        group;
    int        set;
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
  prior_beat_t prior;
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
    .prior_o           (prior),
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
  int         h_stream      [    $];
  int         y_stream      [    $];
  int         y_expect      [    $];
  int         y_push_q      [    $];
  int         h_expect      [    $];
  int         h_push_q      [    $];
  longint     kill_time     [int];
  bit         job_started   [int];
  bit         job_ended     [int];
  int         unpushed      [int];
  int         slot_job      [Slots];
  int         errors;
  int         frames_seen;
  int         tokens_seen;
  int         y_drops_seen;
  int         h_frames_seen;
  int         h_drops_seen;
  int         back_to_back;
  bit         writer_done;

  // scenario counts that the end of the run checks
  int         h_full_waits;
  int         y_full_waits;
  int         h_ahead_hits;
  int         partial_pair_hits;
  int         kill_inflight_hits;

  // unit pair of each stride-15 group-segment, in the order its H frames were seen
  int         segment_pair  [string];
  bit         last_pair;

  // lane frame in progress
  int         lane_id;
  int         lane_beat;
  frame_tag_t lane_tag;
  longint     lane_last_eof;
  int         lane_last_id;
  longint     lane_last_sof;

  // activity pulses with the ports whose frames took them, and frame starts not yet paired
  longint     act_times     [    $];
  bit   [1:0] act_taken     [    $];
  longint     start_times   [    $];
  bit         start_on_mx   [    $];
  int         act_pulses;
  int         act_shared;
  int         frames_paired [2];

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

  // Basepoint k of a group sits at lane 5k. Stride 15 has basepoints 0 and 3 only, which the
  // unit pair of the group-segment serves.
  function automatic bit unit_serves(int j, int g, int k);
    if (jobs[j].stride15 && k != 0 && k != Bpus - 1) return 1'b0;
    return 5 * k < group_lanes(j, g);
  endfunction

  function automatic int unit_of(int j, int k, int pair);
    return jobs[j].stride15 ? (k ^ pair) : k;
  endfunction

  // channel sets: bit s of set_starts starts a set at symbol s
  function automatic int set_of_symbol(int j, int s);
    int d;
    d = 0;
    for (int b = 1; b <= s; b++) begin
      if (jobs[j].set_starts & (1 << b)) d++;
    end
    return d;
  endfunction

  function automatic int set_count(int j);
    return set_of_symbol(j, jobs[j].nsym - 1) + 1;
  endfunction

  function automatic bit last_of_set(int j, int s);
    return s == jobs[j].nsym - 1 || (jobs[j].set_starts & (1 << (s + 1))) != 0;
  endfunction

  function automatic string segment_key(int j, int g, int d);
    return $sformatf("%0d/%0d/%0d", j, g, d);
  endfunction

  // the pair of a group-segment, or -1 while none of its H frames was seen
  function automatic int pair_of(int j, int g, int d);
    string key;
    if (!jobs[j].stride15) return 0;
    key = segment_key(j, g, d);
    return segment_pair.exists(key) ? segment_pair[key] : -1;
  endfunction

  // the pair that the next H frame of a group-segment must name
  function automatic int h_pair_expected(int id);
    int pair;
    pair = pair_of(segs[id].job, segs[id].group, segs[id].set);
    if (pair >= 0) return pair;
    return int'(!last_pair);
  endfunction

  function automatic void h_pair_seen(int id, int pair);
    if (!jobs[segs[id].job].stride15) return;
    segment_pair[segment_key(segs[id].job, segs[id].group, segs[id].set)] = pair;
    last_pair = 1'(pair);
  endfunction

  // segment streams in read DMA order, both in group-segment order
  function automatic void add_seg(int j, seg_kind_e kind, int g, int index, int d);
    seg_rec_t s;
    s = '{
        job: j,
        kind: kind,
        group: g,
        set: d,
        index: index,
        err: 1'b0,
        base: 0,
        beats: 0,
        accept_time: 0
    };
    if (kind == SegY) s.beats = 2 * group_lanes(j, g) + (jobs[j].soft_input ? jobs[j].users : 0);
    else if (kind == SegH) s.beats = h_seg_beats(j, g, index);
    segs.push_back(s);
    if (kind == SegH) h_stream.push_back(segs.size() - 1);
    else y_stream.push_back(segs.size() - 1);
  endfunction

  function automatic void build_stream();
    for (int j = 0; j < jobs.size(); j++) begin
      for (int g = 0; g < jobs[j].groups; g++) begin
        for (int d = 0; d < set_count(j); d++) begin
          add_h(j, g, d);
          for (int s = 0; s < jobs[j].nsym; s++) begin
            if (set_of_symbol(j, s) == d) add_seg(j, SegY, g, s, d);
          end
        end
      end
      add_seg(j, SegEoj, 0, 0, 0);
    end
  endfunction

  function automatic bit job_killed(int j);
    return kill_time.exists(j);
  endfunction

  function automatic bit droppable(int id);
    return segs[id].kind != SegEoj && (segs[id].err || job_killed(segs[id].job));
  endfunction

  // a segment that can no longer be issued, so a frame of a later job with the same tag is not
  // taken for it
  function automatic bit surely_dropped(int id);
    if (segs[id].kind == SegEoj) return 1'b0;
    return segs[id].err || (job_killed(
        segs[id].job
    ) && cycle > kill_time[segs[id].job] + KillSlack);
  endfunction

  function automatic void queue_segment(int id);
    if (segs[id].kind == SegH) begin
      h_expect.push_back(id);
      h_push_q.push_back(id);
    end else begin
      y_expect.push_back(id);
      y_push_q.push_back(id);
    end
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
    // The slot is freed once neither the read DMA nor the feeder holds a segment of its job and
    // no basepoint unit still works on one of its H frames, so a killed job leaves no matrix.
    while (slot_job[s] >= 0 && (!slot_free(s) || units_hold_slot(s))) @(negedge clk);
    kill[s] = 1'b0;
    job_ctx[s] = '0;
    job_ctx[s].valid = 1'b1;
    job_ctx[s].groups = group_t'(jobs[j].groups);
    job_ctx[s].nsym = SymWidth'(jobs[j].nsym);
    job_ctx[s].users = UserCntWidth'(jobs[j].users);
    job_ctx[s].columns = UserCntWidth'(jobs[j].columns);
    job_ctx[s].stride15 = jobs[j].stride15;
    job_ctx[s].beamspace = jobs[j].beamspace;
    job_ctx[s].soft_input = jobs[j].soft_input;
    for (int u = 0; u < Users; u++) job_ctx[s].qm[u] = jobs[j].qm[u];
    job_ctx[s].set_starts = MaxSymbols'(jobs[j].set_starts | 1) & MaxSymbols'((1 << jobs[j].nsym) - 1);
    job_ctx[s].sets = (SetWidth + 1)'(set_count(j));
    job_ctx[s].nsc = NscWidth'(16 * (jobs[j].groups - 1) + jobs[j].last_lanes);
    for (int l = 0; l < Lanes; l++) job_ctx[s].last_mask[l] = l < jobs[j].last_lanes;
    job_start = '{valid: 1'b1, slot: slot_t'(s)};
    @(negedge clk);
    job_start = '0;
    slot_job[s] = j;
    job_started[j] = 1'b1;
  endtask

  // starts the jobs in order, each once its slot is free
  task automatic job_starter();
    foreach (jobs[j]) start_job(j);
  endtask

  // The read DMA model walks both streams. Each segment reserves its words in its own ring,
  // then one word is written a cycle, H ahead of Y, and the segment is pushed after its last
  // word. After a kill the read DMA still delivers two segments it had in flight, then stops.
  task automatic writer();
    int next[2];
    int current[2];
    int written[2];
    int pushed[int];
    int after_kill[int];
    next = '{0, 0};
    current = '{-1, -1};
    written = '{0, 0};
    forever begin
      int pick;
      if (next[0] >= h_stream.size() && next[1] >= y_stream.size() && current[0] < 0 &&
          current[1] < 0) begin
        break;
      end

      // reserve the next segment of each stream
      for (int st = 0; st < 2; st++) begin
        int id;
        int j;
        bit h_ring;
        if (current[st] >= 0) continue;
        if (st == 0 ? next[0] >= h_stream.size() : next[1] >= y_stream.size()) continue;
        id = (st == 0) ? h_stream[next[0]] : y_stream[next[1]];
        j = segs[id].job;
        h_ring = st == 0;
        if (!job_started.exists(j)) continue;
        if (!pushed.exists(j)) pushed[j] = 0;
        if (segs[id].kind != SegEoj) begin
          if (jobs[j].kill_after >= 0 && pushed[j] == jobs[j].kill_after && !job_killed(j)) begin
            kill_job(j);
            after_kill[j] = 0;
          end
          if (job_killed(j) && after_kill[j] >= 2) begin
            next[st]++;
            continue;
          end
          if (h_ring ? h_free < segs[id].beats : y_free < segs[id].beats) begin
            if (h_ring) h_full_waits++;
            else y_full_waits++;
            continue;
          end
          if (job_killed(j)) after_kill[j]++;
          if (pushed[j] == jobs[j].err_seg) segs[id].err = 1'b1;
          pushed[j]++;
        end
        if (h_ring) begin
          h_free -= segs[id].beats;
          h_alloc_total += segs[id].beats;
          segs[id].base = h_alloc;
        end else begin
          y_free -= segs[id].beats;
          y_alloc_total += segs[id].beats;
          segs[id].base = y_alloc;
        end
        if (!unpushed.exists(j)) unpushed[j] = 0;
        unpushed[j]++;
        current[st] = id;
        written[st] = 0;
        next[st]++;
      end

      // one word a cycle on the staging write port
      pick = -1;
      for (int st = 1; st >= 0; st--) begin
        if (current[st] >= 0 && written[st] < segs[current[st]].beats) pick = st;
      end
      if (pick >= 0 && $urandom_range(99) >= write_gap_pct) begin
        int id;
        int w;
        id = current[pick];
        w = written[pick];
        stg_wr_valid = 1'b1;
        stg_wr_ring  = pick == 0;
        stg_wr_data  = word_data(id, w);
        if (pick == 0) begin
          // the bits above the H ring's address are not used, so drive them with noise
          stg_wr_addr = StgAddrWidth'(h_alloc) |
              (StgAddrWidth'($urandom_range(1)) << HStgAddrWidth);
          h_alloc = (h_alloc + 1) % HRingWords;
        end else begin
          stg_wr_addr = StgAddrWidth'(y_alloc);
          y_alloc = (y_alloc + 1) % YRingWords;
        end
        written[pick]++;
      end
      @(negedge clk);
      stg_wr_valid = 1'b0;
      stg_wr_ring  = 1'($urandom_range(1));

      // push whole segments, and kill the job of a read error once its segment is on its way
      for (int st = 0; st < 2; st++) begin
        int id;
        id = current[st];
        if (id >= 0 && written[st] == segs[id].beats) begin
          queue_segment(id);
          if (segs[id].err && !job_killed(segs[id].job)) begin
            kill_job(segs[id].job);
            after_kill[segs[id].job] = 0;
          end
          current[st] = -1;
        end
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
    s.set   = set_t'(segs[id].set);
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

  // H segments taken by the feeder whose ring words are not back yet, in ring order
  localparam int HSegmentsHeld = 6;

  int h_held_beats[$];
  int h_held_peak;

  task automatic h_pusher();
    forever begin
      int id;
      while (h_push_q.size() == 0) @(negedge clk);
      id = h_push_q.pop_front();
      while ($urandom_range(99) < push_gap_pct) @(negedge clk);
      hseg_valid = 1'b1;
      hseg = seg_of(id);
      while (!hseg_ready) @(negedge clk);
      @(negedge clk);
      segs[id].accept_time = cycle;
      unpushed[segs[id].job]--;
      h_held_beats.push_back(segs[id].beats);
      if (h_held_beats.size() > HSegmentsHeld) begin
        $error("feeder holds %0d H segments", h_held_beats.size());
        errors++;
      end
      if (h_held_beats.size() > h_held_peak) h_held_peak = h_held_beats.size();
      hseg_valid = 1'b0;
      hseg = '0;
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
      if (h_held_beats.size() == 0 || h_held_beats[0] != int'(hstg_free_words)) begin
        $error("feeder returned %0d H ring words, not those of its oldest H segment",
               hstg_free_words);
        errors++;
      end
      if (h_held_beats.size() != 0) void'(h_held_beats.pop_front());
    end
  end

  // basepoint units and matrix halves
  bit     unit_busy      [Bpus];
  longint unit_done_due  [Bpus];
  int     unit_job       [Bpus];
  int     unit_slot      [Bpus];
  int     unit_group     [Bpus];
  int     unit_set       [Bpus];
  longint unit_free_since[Bpus];
  bit     half_valid     [Bpus] [2];
  int     half_slot      [Bpus] [2];
  int     half_group     [Bpus] [2];
  int     half_set       [Bpus] [2];
  longint half_since     [Bpus] [2];

  always_comb begin
    for (int k = 0; k < Bpus; k++) begin
      for (int h = 0; h < 2; h++) begin
        half_ready[k][h].valid = half_valid[k][h];
        half_ready[k][h].slot  = slot_t'(half_slot[k][h]);
        half_ready[k][h].group = group_t'(half_group[k][h]);
        half_ready[k][h].set   = set_t'(half_set[k][h]);
      end
    end
  end

  function automatic void release_halves(int slot, int group, int set, bit whole_slot);
    for (int k = 0; k < Bpus; k++) begin
      for (int h = 0; h < 2; h++) begin
        if (half_valid[k][h] && half_slot[k][h] == slot &&
            (whole_slot || (half_group[k][h] == group && half_set[k][h] == set))) begin
          half_valid[k][h] = 1'b0;
        end
      end
    end
  endfunction

  function automatic bit half_ready_for(int k, int slot, int group, int set, longint limit);
    for (int h = 0; h < 2; h++) begin
      if (half_valid[k][h] && half_slot[k][h] == slot && half_group[k][h] == group &&
          half_set[k][h] == set && half_since[k][h] <= limit) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void kill_job(int j);
    kill[jobs[j].slot] = 1'b1;
    kill_time[j] = cycle;
    for (int k = 0; k < Bpus; k++) begin
      if (unit_busy[k] && unit_job[k] == j) begin
        kill_inflight_hits++;
        break;
      end
    end
  endfunction

  function automatic bit units_hold_slot(int s);
    for (int k = 0; k < Bpus; k++) begin
      if (unit_busy[k] && unit_slot[k] == s) return 1'b1;
    end
    return 1'b0;
  endfunction

  // a unit pulses done once its terms are out, which needs a free half
  always @(negedge clk) begin
    bpu_done = '0;
    if (rst_n) begin
      for (int s = 0; s < Slots; s++) begin
        if (kill[s]) release_halves(s, 0, 0, 1'b1);
      end
      for (int k = 0; k < Bpus; k++) begin
        if (unit_busy[k] && cycle >= unit_done_due[k]) begin
          for (int h = 0; h < 2; h++) begin
            if (unit_busy[k] && !half_valid[k][h]) begin
              half_valid[k][h] = 1'b1;
              half_slot[k][h] = unit_slot[k];
              half_group[k][h] = unit_group[k];
              half_set[k][h] = unit_set[k];
              // a matrix that turns ready while its slot is killed is freed at once
              half_valid[k][h] = !kill[unit_slot[k]];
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
                                  bit stride15, int kill_after, int err_seg, int set_starts,
                                  int interference = 0);
    jobs.push_back('{slot: slot, groups: groups, last_lanes: last_lanes, nsym: nsym,
                   users: users, columns: users + interference, stride15: stride15,
                   beamspace: Cfg.has_fft ? 1'($urandom_range(1)) : 1'b0, kill_after: kill_after,
                   err_seg: err_seg, set_starts: set_starts & ((1 << nsym) - 2),
                   soft_input: 1'b0, qm: '0});
  endfunction

  // half the random jobs have channel sets, from a random start mask below S
  function automatic int random_set_starts();
    return ($urandom_range(1) == 0) ? 0 : int'($urandom_range(16'hffff)) & 16'h1ffe;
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
              1'($urandom_range(1)), kill_after, err_seg, random_set_starts());
    end
  endfunction

  // jobs whose H segments carry interference vectors behind the users' channel estimates: U + K
  // at the build's user count, below it, with a read error and with a kill, then random ones
  function automatic void irc_jobs(int count);
    add_job(jobs.size() % Slots, 3, 16, 3, Users - 2, 1'b0, -1, -1, 0, 2);
    add_job(jobs.size() % Slots, 2, 12, 2, 1, 1'b1, -1, -1, 'b10, Users - 1);
    add_job(jobs.size() % Slots, 2, 8, 4, 3, 1'b0, -1, 2, 0, 1);
    add_job(jobs.size() % Slots, 2, 16, 2, Users / 2, 1'b0, 3, -1, 0, Users / 2);
    add_job(jobs.size() % Slots, 1, 16, 5, Users, 1'b0, -1, -1, 'b1100, 0);
    for (int i = 0; i < count; i++) begin
      int users;
      int groups;
      int nsym;
      users = $urandom_range(Users, 1);
      groups = $urandom_range(4, 1);
      nsym = $urandom_range(13, 1);
      add_job(jobs.size() % Slots, groups, 4 * $urandom_range(4, 1), nsym, users,
              1'($urandom_range(1)), -1, -1, random_set_starts(), $urandom_range(Users - users));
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
    act_times.delete();
    act_taken.delete();
    start_times.delete();
    start_on_mx.delete();
    act_pulses = 0;
    act_shared = 0;
    frames_paired = '{0, 0};
    for (int s = 0; s < Slots; s++) slot_job[s] = -1;
    h_frames_seen = 0;
    h_drops_seen = 0;
    h_full_waits = 0;
    y_full_waits = 0;
    h_ahead_hits = 0;
    partial_pair_hits = 0;
    kill_inflight_hits = 0;
    last_pair = 1'b1;
    for (int k = 0; k < Bpus; k++) begin
      unit_busy[k] = 1'b0;
      unit_job[k] = -1;
      unit_free_since[k] = 0;
      for (int h = 0; h < 2; h++) begin
        half_valid[k][h] = 1'b0;
        half_slot[k][h]  = 0;
        half_group[k][h] = 0;
        half_set[k][h]   = 0;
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

  // the units whose matrices a Y frame reads, or none while its pair is not known
  function automatic int y_units(int id);
    int j;
    int pair;
    int targets;
    j = segs[id].job;
    pair = pair_of(j, segs[id].group, segs[id].set);
    targets = 0;
    if (pair < 0) return 0;
    for (int k = 0; k < Bpus; k++) begin
      if (unit_serves(j, segs[id].group, k)) targets |= 1 << unit_of(j, k, pair);
    end
    return targets;
  endfunction

  function automatic bit y_could_issue(int id, longint decision);
    int j;
    int targets;
    bit ready;
    j = segs[id].job;
    targets = y_units(id);
    ready = targets != 0 && credit_hist.exists(decision - 2) &&
        credit_hist[decision-2] >= jobs[j].users;
    for (int k = 0; k < Bpus; k++) begin
      if (targets & (1 << k)) begin
        ready &= half_ready_for(k, jobs[j].slot, segs[id].group, segs[id].set, decision - 2);
      end
    end
    return ready;
  endfunction

  function automatic void issue_y(int id);
    int j;
    int targets;
    j = segs[id].job;
    targets = y_units(id);
    if (targets == 0) begin
      $error("Y frame of group %0d set %0d issued before any of its H frames", segs[id].group,
             segs[id].set);
      errors++;
    end
    for (int k = 0; k < Bpus; k++) begin
      if ((targets & (1 << k)) && !half_ready_for(
              k, jobs[j].slot, segs[id].group, segs[id].set, cycle
          )) begin
        $error("Y frame of group %0d set %0d issued without the matrix of unit %0d",
               segs[id].group, segs[id].set, k);
        errors++;
      end
    end
    take_credit(jobs[j].users);
  endfunction

  function automatic void issue_h(int k, int id, longint latency);
    int j;
    j = segs[id].job;
    if (unit_busy[k]) begin
      $error("H frame issued to busy basepoint unit %0d", k);
      errors++;
    end
    unit_busy[k] = 1'b1;
    unit_done_due[k] = cycle + latency;
    unit_job[k] = j;
    unit_slot[k] = jobs[j].slot;
    unit_group[k] = segs[id].group;
    unit_set[k] = segs[id].set;
  endfunction

  // expected Y frame tag, with the pair of its group-segment's H frames
  function automatic frame_tag_t expected_y_tag(int id);
    frame_tag_t tag;
    seg_rec_t s;
    int j;
    s = segs[id];
    j = s.job;
    tag = '0;
    tag.kind = FrameY;
    tag.slot = slot_t'(jobs[j].slot);
    tag.group = group_t'(s.group);
    tag.set = set_t'(s.set);
    tag.index = SymWidth'(s.index);
    tag.stride15 = jobs[j].stride15;
    tag.beamspace = jobs[j].beamspace;
    tag.soft_input = jobs[j].soft_input;
    for (int l = 0; l < Lanes; l++) tag.lane_mask[l] = l < group_lanes(j, s.group);
    tag.last = last_of_set(j, s.index);
    tag.pair = pair_of(j, s.group, s.set) == 1;
    return tag;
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
    $display("%s: kind %0d job %0d slot %0d group %0d set %0d index %0d err %0d killed %0d", label,
             s.kind, s.job, jobs[s.job].slot, s.group, s.set, s.index, s.err, job_killed(s.job));
  endfunction

  function automatic void show_h_head();
    seg_rec_t s;
    if (h_expect.size() == 0) return;
    s = segs[h_expect[0]];
    $display("H head: job %0d slot %0d group %0d set %0d index %0d err %0d killed %0d", s.job,
             jobs[s.job].slot, s.group, s.set, s.index, s.err, job_killed(s.job));
  endfunction

  function automatic bit h_left_droppable();
    foreach (h_expect[i]) begin
      if (!droppable(h_expect[i])) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit drained();
    return writer_done && y_expect.size() == 0 && h_left_droppable() && y_push_q.size() == 0 &&
        h_push_q.size() == 0 && credit_outstanding == 0 && y_free == YRingWords &&
        h_free == HRingWords && busy == '0;
  endfunction

  function automatic int progress();
    return frames_seen + h_frames_seen + tokens_seen + y_drops_seen + h_drops_seen;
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
        $error("no progress for %0d cycles: %0d Y and %0d H items expected, rings free %0d and %0d",
               TimeoutCycles, y_expect.size(), h_expect.size(), y_free, h_free);
        show_y_head("Y head");
        show_h_head();
        errors++;
        dump_units();
        break;
      end
    end
    repeat (20) @(negedge clk);
  endtask

  // directed jobs and +jobs=N random ones (12 by default), from reset to the end checks
  task automatic run_bench();
    int random_count;
    if (!$value$plusargs("jobs=%d", random_count)) random_count = 12;

    prepare_jobs(random_count);

    release_reset();

    fork
      job_starter();
      writer();
      y_pusher();
      h_pusher();
    join_none

    run_to_end();
    check_end();
  endtask

  // pop expected Y items that the feeder may drop until the observed item is found
  function automatic int match_lane(bit is_token, frame_tag_t tag, int token_slot,
                                    output bit skipped);
    skipped = 1'b0;
    while (y_expect.size() > 0) begin
      int id;
      id = y_expect[0];
      if (!is_token && segs[id].kind == SegY && !surely_dropped(id) && expected_y_tag(id) == tag)
      begin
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

  // pop expected H items that the feeder may drop until the one the frame stands for is found
  function automatic int match_h(frame_tag_t tag, int bpu, output bit skipped);
    skipped = 1'b0;
    while (h_expect.size() > 0) begin
      int id;
      id = h_expect[0];
      if (!surely_dropped(id) && h_frame_matches(id, tag, bpu)) begin
        void'(h_expect.pop_front());
        return id;
      end
      if (!droppable(id)) return -1;
      void'(h_expect.pop_front());
      skipped = 1'b1;
      h_drops_seen++;
    end
    return -1;
  endfunction

  // a Y frame of an earlier group-segment of the same job taken by the feeder and not yet issued
  function automatic bit y_waiting_before(int id, longint limit);
    foreach (y_expect[i]) begin
      int y;
      y = y_expect[i];
      if (segs[y].kind == SegY && !droppable(
              y
          ) && segs[y].job == segs[id].job &&
              (segs[y].group < segs[id].group ||
               (segs[y].group == segs[id].group && segs[y].set < segs[id].set)) &&
              segs[y].accept_time > 0 && segs[y].accept_time <= limit) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // bookkeeping of an H frame, on the lane path or the matrix port
  function automatic void h_frame_seen(int id, int pair, int targets, longint latency);
    int j;
    j = segs[id].job;
    h_frames_seen++;
    if (job_killed(j) && cycle > kill_time[j] + KillSlack) begin
      $error("H frame of killed job %0d issued %0d cycles after the kill", j, cycle - kill_time[j]);
      errors++;
    end
    if (y_waiting_before(id, cycle - 3)) h_ahead_hits++;
    if (jobs[j].stride15 && pair == 1 && !unit_serves(j, segs[id].group, Bpus - 1)) begin
      partial_pair_hits++;
    end
    h_pair_seen(id, pair);
    for (int k = 0; k < Bpus; k++) begin
      if (targets & (1 << k)) issue_h(k, id, latency);
    end
  endfunction

  `include "lane_feeder_prior.svh"

  // lane monitor
  always @(negedge clk) begin
    if (rst_n) begin
      prior_frame = 1'b0;
      if (act) begin
        act_times.push_back(cycle);
        act_taken.push_back(2'b00);
      end
      settle_activity(cycle);

      if (lane.eoj) begin
        bit skipped;
        int id;
        id = match_lane(1'b1, '0, int'(lane.eoj_slot), skipped);
        if (id < 0) begin
          $error("unexpected end-of-job token for slot %0d", lane.eoj_slot);
          errors++;
        end else begin
          job_ended[segs[id].job] = 1'b1;
          release_halves(int'(lane.eoj_slot), 0, 0, 1'b1);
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
          frame_started(1'b0);
          if (lane.tag.kind == FrameH) begin
            lane_id = match_h(lane.tag, -1, skipped);
          end else begin
            lane_id = match_lane(1'b0, lane.tag, 0, skipped);
          end
          if (lane_id < 0) begin
            $error("unexpected lane frame: kind %0d slot %0d group %0d set %0d index %0d pair %0d mask %h",
                   lane.tag.kind, lane.tag.slot, lane.tag.group, lane.tag.set, lane.tag.index,
                   lane.tag.pair, lane.tag.lane_mask);
            errors++;
          end else begin
            int j;
            j = segs[lane_id].job;
            if (job_killed(j) && cycle > kill_time[j] + KillSlack) begin
              $error("lane frame of killed job %0d issued %0d cycles after the kill", j,
                     cycle - kill_time[j]);
              errors++;
            end
            if (lane_last_id >= 0 && !skipped) check_lane_gap(lane_id, cycle);
            if (segs[lane_id].kind == SegH) begin
              lane_h_issued(lane_id, lane.tag);
            end else begin
              frames_seen++;
              lane_frame_issued(lane_id);
            end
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

        prior_frame = 1'b1;
        prior_frame_id = lane_id;
        prior_frame_tag = lane_tag;
        prior_frame_beat = lane_beat;
        lane_beat++;
        if (lane.eof) begin
          if (lane_id >= 0 && segs[lane_id].kind == SegY && lane_tag.last) begin
            release_halves(jobs[segs[lane_id].job].slot, segs[lane_id].group, segs[lane_id].set,
                           1'b0);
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
      check_prior();
    end
  end

  // a slot that holds a taken segment must show busy
  always @(negedge clk) begin
    if (rst_n) begin
      bit [Slots-1:0] held;
      held = '0;
      foreach (y_expect[i]) begin
        int id;
        id = y_expect[i];
        if (segs[id].kind == SegY && segs[id].accept_time > 0 &&
            segs[id].accept_time < cycle - 1 && !droppable(
                id
            )) begin
          held[jobs[segs[id].job].slot] = 1'b1;
        end
      end
      foreach (h_expect[i]) begin
        int id;
        id = h_expect[i];
        if (segs[id].accept_time > 0 && segs[id].accept_time < cycle - 1 && !droppable(id)) begin
          held[jobs[segs[id].job].slot] = 1'b1;
        end
      end
      if ((held & ~busy) != '0) begin
        $error("slot busy %b while the feeder holds segments of slots %b", busy, held);
        errors++;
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
      $display("unit %0d busy %0d: halves %0d(%0d,%0d,%0d) %0d(%0d,%0d,%0d)", k, unit_busy[k],
               half_valid[k][0], half_slot[k][0], half_group[k][0], half_set[k][0],
               half_valid[k][1], half_slot[k][1], half_group[k][1], half_set[k][1]);
    end
  endfunction

  // Every frame restarts the watchdog, on the lane path and on the matrix port alike, so it
  // needs a pulse at most ActivityLead cycles ahead of its first beat, the watchdog's slack on a
  // kill. A lane frame and an H frame on the matrix port that start together may share one
  // pulse, and a pulse that no frame takes is an error.
  function automatic void frame_started(bit on_mx);
    start_times.push_back(cycle);
    start_on_mx.push_back(on_mx);
  endfunction

  // an untaken pulse first, then one taken by a frame of the other port
  function automatic void take_activity(longint start, bit on_mx);
    bit [1:0] port;
    int pick;
    port = on_mx ? 2'b10 : 2'b01;
    pick = -1;
    foreach (act_times[i]) begin
      if (act_times[i] > start) break;
      if (act_times[i] + ActivityLead >= start && act_taken[i] == 2'b00) begin
        pick = i;
        break;
      end
    end
    if (pick < 0) begin
      foreach (act_times[i]) begin
        if (act_times[i] > start) break;
        if (act_times[i] + ActivityLead >= start && (act_taken[i] & port) == 2'b00) begin
          pick = i;
          break;
        end
      end
    end
    if (pick < 0) begin
      $error("%s frame at cycle %0d without an activity pulse in the %0d cycles before it",
             on_mx ? "matrix port" : "lane", start, ActivityLead);
      errors++;
    end else begin
      act_taken[pick] |= port;
      frames_paired[on_mx]++;
    end
  endfunction

  // Frames of the cycles before now are all known, so every pulse that only such frames could
  // take is settled.
  function automatic void settle_activity(longint now);
    while (start_times.size() > 0 && start_times[0] < now) begin
      take_activity(start_times.pop_front(), start_on_mx.pop_front());
    end
    while (act_times.size() > 0 && act_times[0] + ActivityLead < now) begin
      if (act_taken[0] == 2'b00) begin
        $error("activity pulse at cycle %0d without a frame in the %0d cycles after it",
               act_times[0], ActivityLead);
        errors++;
      end
      act_pulses++;
      if (act_taken[0] == 2'b11) act_shared++;
      void'(act_times.pop_front());
      void'(act_taken.pop_front());
    end
  endfunction

  // the checks at the end that every build shares
  function automatic void check_end();
    while (h_expect.size() > 0 && droppable(
        h_expect[0]
    )) begin
      void'(h_expect.pop_front());
      h_drops_seen++;
    end
    if (h_expect.size() > 0) begin
      $error("%0d H segments never issued", h_expect.size());
      errors++;
    end
    check_tokens();
    settle_activity(cycle + ActivityLead + 1);
    $display("%0d activity pulses for %0d lane and %0d matrix port frames, %0d of them shared",
             act_pulses, frames_paired[0], frames_paired[1], act_shared);
    if (Cfg.matrix_port && frames_paired[1] == 0) begin
      $error("no H frame on the matrix port was paired with an activity pulse");
      errors++;
    end
    if (y_freed_total != y_alloc_total || h_freed_total != h_alloc_total) begin
      $error("ring words not all returned: Y %0d of %0d, H %0d of %0d", y_freed_total,
             y_alloc_total, h_freed_total, h_alloc_total);
      errors++;
    end
    if (h_drops_seen == 0 || y_drops_seen == 0) begin
      $error("kills and read errors dropped %0d H and %0d Y segments, both must be exercised",
             h_drops_seen, y_drops_seen);
      errors++;
    end
    if (h_full_waits == 0 || y_full_waits == 0) begin
      $error("the H ring was full in %0d cycles and the Y ring in %0d, both must fill",
             h_full_waits, y_full_waits);
      errors++;
    end
    if (h_ahead_hits == 0) begin
      $error("no H frame was issued while Y frames of an earlier group-segment waited");
      errors++;
    end
    if (partial_pair_hits == 0) begin
      $error("no partial last group at stride 15 was served by the pair {1, 2}");
      errors++;
    end
    if (kill_inflight_hits == 0) begin
      $error("no job was killed while its H frames were in the basepoint units");
      errors++;
    end
    $display("%0d and %0d cycles with the H and Y rings full, %0d H frames ahead of earlier Y",
             h_full_waits, y_full_waits, h_ahead_hits);
    $display("%0d partial stride-15 H frames on the pair {1, 2}, %0d kills with H frames in flight",
             partial_pair_hits, kill_inflight_hits);
    if (h_held_peak != HSegmentsHeld) begin
      $error("the feeder held at most %0d H segments, never its limit of %0d", h_held_peak,
             HSegmentsHeld);
      errors++;
    end
    $display("at most %0d H segments held by the feeder", h_held_peak);
    if ($test$plusargs("soft")) check_prior_end();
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
    if ($test$plusargs("soft")) soft_jobs(random_count);
    build_stream();
  endfunction
