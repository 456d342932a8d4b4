module tb;
  import lup_pkg::*;

  localparam cfg_t Cfg = CfgFr2;
  localparam int RingWords = StagingWords;
  localparam int CreditStart = int'(Cfg.llr_queue_entries);
  localparam int BpuLatency = 240;
  localparam int TimeoutCycles = 30000;
  localparam int FrameBeats = Antennas;
  localparam int SamplesPerWord = RdDataWidth / 32;
  localparam int MaxCreditPerCycle = (1 << UserCntWidth) - 1;
  localparam int HistoryCycles = 1 << 20;

  typedef struct {
    int slot;
    int groups;
    int last_lanes;
    int nsym;
    int users;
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

  logic clk;
  logic rst_n;
  longint cycle;

  job_ctx_array_t job_ctx;
  job_start_t job_start;
  logic [Slots-1:0] kill;
  logic stg_wr_valid;
  logic [StgAddrWidth-1:0] stg_wr_addr;
  logic [RdDataWidth-1:0] stg_wr_data;
  logic stg_free_valid;
  logic [StgAddrWidth:0] stg_free_words;
  logic seg_valid;
  logic seg_ready;
  seg_t seg;
  logic [Bpus-1:0] bpu_done;
  bpu_halves_t [Bpus-1:0] half_ready;
  logic llr_credit_valid;
  logic [UserCntWidth-1:0] llr_credit;
  lane_beat_t lane;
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
    .stg_free_valid_o  (stg_free_valid),
    .stg_free_words_o  (stg_free_words),
    .seg_valid_i       (seg_valid),
    .seg_ready_o       (seg_ready),
    .seg_i             (seg),
    .bpu_done_i        (bpu_done),
    .half_ready_i      (half_ready),
    .llr_credit_valid_i(llr_credit_valid),
    .llr_credit_i      (llr_credit),
    .lane_o            (lane),
    .busy_o            (busy),
    .act_o             (act)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // scenario state
  job_t     jobs         [    $];
  seg_rec_t segs         [    $];
  int       stream       [    $];
  int       expect_q     [    $];
  int       push_q       [    $];
  longint   kill_time    [int];
  bit       job_started  [int];
  bit       job_ended    [int];
  int       slot_job     [Slots];
  int       errors;
  int       frames_seen;
  int       tokens_seen;
  int       drops_seen;
  int       back_to_back;
  bit       writer_done;

  // lane data patterns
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

  // basepoint unit k serves lane 5k; stride 15 uses units 0 and 3 only
  function automatic bit unit_serves(int j, int g, int k);
    if (jobs[j].stride15 && k != 0 && k != Bpus - 1) return 1'b0;
    return 5 * k < group_lanes(j, g);
  endfunction

  function automatic int h_lo_unit(int j, int h);
    return jobs[j].stride15 ? 0 : 2 * h;
  endfunction

  function automatic int h_hi_unit(int j, int h);
    return jobs[j].stride15 ? Bpus - 1 : 2 * h + 1;
  endfunction

  function automatic int h_frames(int j, int g);
    if (jobs[j].stride15) return 1;
    return (group_lanes(j, g) > 10) ? 2 : 1;
  endfunction

  function automatic frame_tag_t expected_tag(int id);
    frame_tag_t tag;
    seg_rec_t s;
    int j;
    s = segs[id];
    j = s.job;
    tag = '0;
    tag.slot = slot_t'(jobs[j].slot);
    tag.group = group_t'(s.group);
    tag.index = SymWidth'(s.index);
    tag.stride15 = jobs[j].stride15;
    tag.beamspace = jobs[j].beamspace;
    if (s.kind == SegY) begin
      tag.kind = FrameY;
      for (int l = 0; l < Lanes; l++) tag.lane_mask[l] = l < group_lanes(j, s.group);
      tag.last = s.index == jobs[j].nsym - 1;
    end else begin
      tag.kind = FrameH;
      tag.bpu_lo = BpuIdxWidth'(h_lo_unit(j, s.index));
      tag.bpu_hi = BpuIdxWidth'(h_hi_unit(j, s.index));
      tag.bpu_lo_valid = unit_serves(j, s.group, h_lo_unit(j, s.index));
      tag.bpu_hi_valid = unit_serves(j, s.group, h_hi_unit(j, s.index));
      for (int u = 0; u < jobs[j].users; u++) begin
        tag.lane_mask[u] = tag.bpu_lo_valid;
        tag.lane_mask[Lanes/2+u] = tag.bpu_hi_valid;
      end
    end
    return tag;
  endfunction

  function automatic int lane_word(int id, int l);
    if (segs[id].kind == SegH && l >= Lanes / 2) begin
      return 2 * jobs[segs[id].job].users + 2 * (l - Lanes / 2);
    end
    return 2 * l;
  endfunction

  function automatic int targets_of(int id);
    int targets;
    frame_tag_t tag;
    targets = 0;
    tag = expected_tag(id);
    if (segs[id].kind == SegH) begin
      if (tag.bpu_lo_valid) targets |= 1 << tag.bpu_lo;
      if (tag.bpu_hi_valid) targets |= 1 << tag.bpu_hi;
    end else begin
      for (int k = 0; k < Bpus; k++) begin
        if (unit_serves(segs[id].job, segs[id].group, k)) targets |= 1 << k;
      end
    end
    return targets;
  endfunction

  // segment stream in read DMA order
  function automatic void add_seg(int j, seg_kind_e kind, int g, int index);
    seg_rec_t s;
    int bps;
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
    if (kind == SegY) begin
      s.beats = 2 * group_lanes(j, g);
    end else if (kind == SegH) begin
      bps = int'(unit_serves(j, g, h_lo_unit(j, index))) +
          int'(unit_serves(j, g, h_hi_unit(j, index)));
      s.beats = 2 * jobs[j].users * bps;
    end
    segs.push_back(s);
    stream.push_back(segs.size() - 1);
  endfunction

  function automatic void add_h(int j, int g);
    for (int h = 0; h < h_frames(j, g); h++) add_seg(j, SegH, g, h);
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

  // read DMA model: reserve, write at up to one word per cycle, then push
  int     ring_alloc;
  int     ring_free;
  longint freed_total;
  longint alloc_total;
  int     write_gap_pct;
  int     push_gap_pct;

  task automatic start_job(int j);
    int s;
    s = jobs[j].slot;
    while (slot_job[s] >= 0 && (!job_ended.exists(slot_job[s]) || busy[s])) @(negedge clk);
    kill[s] = 1'b0;
    job_ctx[s] = '0;
    job_ctx[s].valid = 1'b1;
    job_ctx[s].groups = group_t'(jobs[j].groups);
    job_ctx[s].nsym = SymWidth'(jobs[j].nsym);
    job_ctx[s].users = UserCntWidth'(jobs[j].users);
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
    while (ring_free < segs[id].beats) @(negedge clk);
    ring_free -= segs[id].beats;
    alloc_total += segs[id].beats;
    segs[id].base = ring_alloc;
    for (int w = 0; w < segs[id].beats; w++) begin
      while ($urandom_range(99) < write_gap_pct) @(negedge clk);
      stg_wr_valid = 1'b1;
      stg_wr_addr  = StgAddrWidth'(ring_alloc);
      stg_wr_data  = word_data(id, w);
      ring_alloc   = (ring_alloc + 1) % RingWords;
      @(negedge clk);
      stg_wr_valid = 1'b0;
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
      write_segment(id);
      expect_q.push_back(id);
      push_q.push_back(id);
      // a read error kills its job once the errored segment is on its way
      if (segs[id].err && !job_killed(j)) begin
        kill[jobs[j].slot] = 1'b1;
        kill_time[j] = cycle;
        after_kill[j] = 0;
      end
    end
    writer_done = 1'b1;
  endtask

  task automatic pusher();
    forever begin
      int id;
      while (push_q.size() == 0) @(negedge clk);
      id = push_q.pop_front();
      while ($urandom_range(99) < push_gap_pct) @(negedge clk);
      seg_valid = 1'b1;
      seg.kind  = segs[id].kind;
      seg.slot  = slot_t'(jobs[segs[id].job].slot);
      seg.group = group_t'(segs[id].group);
      seg.index = SymWidth'(segs[id].index);
      seg.err   = segs[id].err;
      seg.base  = StgAddrWidth'(segs[id].base);
      seg.beats = 6'(segs[id].beats);
      // ready depends on registered state only, so its value at the negedge holds to the edge
      while (!seg_ready) @(negedge clk);
      @(negedge clk);
      segs[id].accept_time = cycle;
      seg_valid = 1'b0;
      seg = '0;
    end
  endtask

  // ring words returned by the feeder
  always @(negedge clk) begin
    if (rst_n && stg_free_valid) begin
      ring_free += int'(stg_free_words);
      freed_total += longint'(stg_free_words);
      if (freed_total > alloc_total) begin
        $error("feeder freed %0d words but only %0d were reserved", freed_total, alloc_total);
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

  // lane monitor
  int         cur_id;
  int         beat;
  frame_tag_t cur_tag;
  longint     last_eof;
  int         last_id;
  longint     last_sof;

  function automatic bit droppable(int id);
    return segs[id].kind != SegEoj && (segs[id].err || job_killed(segs[id].job));
  endfunction

  // pop expected items that the feeder may drop until the observed item is found
  function automatic int match_expected(bit is_token, frame_tag_t tag, int token_slot,
                                        output bit skipped);
    skipped = 1'b0;
    while (expect_q.size() > 0) begin
      int id;
      id = expect_q[0];
      if (!is_token && segs[id].kind != SegEoj && !segs[id].err && expected_tag(id) == tag) begin
        void'(expect_q.pop_front());
        return id;
      end
      if (is_token && segs[id].kind == SegEoj && jobs[segs[id].job].slot == token_slot) begin
        void'(expect_q.pop_front());
        return id;
      end
      if (!droppable(id)) return -1;
      void'(expect_q.pop_front());
      skipped = 1'b1;
      drops_seen++;
    end
    return -1;
  endfunction

  // an idle cycle between frames is only allowed when some issue condition was missing
  task automatic check_gap(int id, longint sof);
    longint decision;
    int j;
    bit ready;
    decision = last_eof - 1;
    j = segs[id].job;
    ready = segs[id].accept_time <= last_sof + 8;
    if (segs[id].kind == SegY) begin
      ready &= credit_hist.exists(decision - 2) && credit_hist[decision-2] >= jobs[j].users;
      for (int k = 0; k < Bpus; k++) begin
        if (unit_serves(j, segs[id].group, k)) begin
          ready &= half_ready_for(k, jobs[j].slot, segs[id].group, decision - 2);
        end
      end
    end else begin
      for (int k = 0; k < Bpus; k++) begin
        if (targets_of(id) & (1 << k)) begin
          ready &= !unit_busy[k] && unit_free_since[k] <= decision - 2;
        end
      end
    end
    if (ready && sof != last_eof + 1) begin
      $error("idle cycles before frame %0d: sof at %0d, previous eof at %0d", id, sof, last_eof);
      errors++;
    end
    if (sof == last_eof + 1) back_to_back++;
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      if (lane.eoj) begin
        bit skipped;
        int id;
        id = match_expected(1'b1, '0, int'(lane.eoj_slot), skipped);
        if (id < 0) begin
          $error("unexpected end-of-job token for slot %0d", lane.eoj_slot);
          errors++;
        end else begin
          job_ended[segs[id].job] = 1'b1;
          release_halves(int'(lane.eoj_slot), 0, 1'b1);
          take_credit(1);
          tokens_seen++;
        end
        last_id = -1;
      end

      if (lane.valid) begin
        if (lane.sof) begin
          bit skipped;
          if (beat != 0) begin
            $error("frame started after %0d beats of the previous one", beat);
            errors++;
          end
          cur_tag = lane.tag;
          cur_id  = match_expected(1'b0, lane.tag, 0, skipped);
          if (cur_id < 0) begin
            $error("unexpected frame: kind %0d slot %0d group %0d index %0d mask %h", lane.tag.kind,
                   lane.tag.slot, lane.tag.group, lane.tag.index, lane.tag.lane_mask);
            errors++;
          end else begin
            int j;
            j = segs[cur_id].job;
            frames_seen++;
            if (job_killed(j) && cycle > kill_time[j] + 3) begin
              $error("frame of killed job %0d issued %0d cycles after the kill", j,
                     cycle - kill_time[j]);
              errors++;
            end
            if (last_id >= 0 && !skipped) check_gap(cur_id, cycle);
            if (segs[cur_id].kind == SegY) begin
              for (int k = 0; k < Bpus; k++) begin
                if (unit_serves(
                        j, segs[cur_id].group, k
                    ) && !half_ready_for(
                        k, jobs[j].slot, segs[cur_id].group, cycle
                    )) begin
                  $error("Y frame of group %0d issued without the matrix of unit %0d",
                         segs[cur_id].group, k);
                  errors++;
                end
              end
              take_credit(jobs[j].users);
            end else begin
              for (int k = 0; k < Bpus; k++) begin
                if (targets_of(cur_id) & (1 << k)) begin
                  if (unit_busy[k]) begin
                    $error("H frame issued to busy basepoint unit %0d", k);
                    errors++;
                  end
                  unit_busy[k] = 1'b1;
                  unit_done_due[k] = cycle + BpuLatency;
                  unit_slot[k] = jobs[j].slot;
                  unit_group[k] = segs[cur_id].group;
                end
              end
            end
            last_sof = cycle;
          end
        end else if (beat == 0) begin
          $error("frame without sof");
          errors++;
        end

        if (lane.tag != cur_tag) begin
          $error("tag changed inside a frame at beat %0d", beat);
          errors++;
        end
        if (lane.sof != (beat == 0) || lane.eof != (beat == FrameBeats - 1)) begin
          $error("sof or eof misplaced at beat %0d", beat);
          errors++;
        end

        if (cur_id >= 0) begin
          for (int l = 0; l < Lanes; l++) begin
            logic [31:0] exp_sample;
            cplx16_t exp_data;
            if (cur_tag.lane_mask[l]) begin
              exp_sample = pattern(cur_id, lane_word(cur_id, l) + beat / SamplesPerWord,
                                   beat % SamplesPerWord);
              exp_data.re = exp_sample[15:0];
              exp_data.im = exp_sample[31:16];
            end else begin
              exp_data = '0;
            end
            if (lane.data[l] !== exp_data) begin
              $error("frame %0d lane %0d antenna %0d: got %h expected %h", cur_id, l, beat,
                     lane.data[l], exp_data);
              errors++;
            end
          end
        end

        beat++;
        if (lane.eof) begin
          if (cur_id >= 0 && segs[cur_id].kind == SegY && cur_tag.last) begin
            release_halves(jobs[segs[cur_id].job].slot, segs[cur_id].group, 1'b0);
          end
          beat = 0;
          last_eof = cycle;
          last_id = cur_id;
        end
      end else if (beat != 0) begin
        $error("frame interrupted after %0d beats", beat);
        errors++;
        beat = 0;
      end
    end
  end

  // scenarios
  function automatic void add_job(int slot, int groups, int last_lanes, int nsym, int users,
                                  bit stride15, int kill_after, int err_seg, bit prefetch_next);
    jobs.push_back('{slot: slot, groups: groups, last_lanes: last_lanes, nsym: nsym,
                   users: users, stride15: stride15, beamspace: 1'($urandom_range(1)),
                   kill_after: kill_after, err_seg: err_seg, prefetch_next: prefetch_next});
  endfunction

  function automatic void directed_jobs();
    add_job(0, 3, 16, 4, 8, 1'b0, -1, -1, 1'b1);
    add_job(1, 2, 12, 3, 3, 1'b1, -1, -1, 1'b0);
    add_job(0, 2, 12, 2, 5, 1'b0, -1, 4, 1'b0);
    add_job(1, 1, 4, 13, 1, 1'b0, -1, -1, 1'b1);
    add_job(0, 3, 16, 3, 8, 1'b1, 7, -1, 1'b0);
    add_job(1, 2, 8, 2, 2, 1'b0, 0, -1, 1'b0);
    add_job(0, 2, 8, 13, 7, 1'b1, -1, -1, 1'b1);
    add_job(1, 2, 16, 13, 8, 1'b0, -1, -1, 1'b0);
  endfunction

  function automatic void random_jobs(int count);
    for (int i = 0; i < count; i++) begin
      int groups;
      int nsym;
      int kill_after;
      int err_seg;
      groups = $urandom_range(4, 1);
      nsym = $urandom_range(13, 1);
      kill_after = ($urandom_range(9) == 0) ? $urandom_range(groups * (nsym + 2)) : -1;
      err_seg = ($urandom_range(4) == 0) ? $urandom_range(groups * (nsym + 2)) : -1;
      add_job(jobs.size() % Slots, groups, 4 * $urandom_range(4, 1), nsym, $urandom_range(8, 1),
              1'($urandom_range(1)), kill_after, err_seg, 1'($urandom_range(1)));
    end
  endfunction

  initial begin
    int random_count;
    longint idle_since;
    int last_progress;
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    job_ctx = '0;
    job_start = '0;
    kill = '0;
    stg_wr_valid = 1'b0;
    stg_wr_addr = '0;
    stg_wr_data = '0;
    seg_valid = 1'b0;
    seg = '0;
    bpu_done = '0;
    llr_credit_valid = 1'b0;
    llr_credit = '0;
    ring_alloc = 0;
    ring_free = RingWords;
    freed_total = 0;
    alloc_total = 0;
    cur_id = -1;
    beat = 0;
    last_id = -1;
    last_eof = 0;
    last_sof = 0;
    credit_outstanding = 0;
    writer_done = 1'b0;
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
    if (!$value$plusargs("jobs=%d", random_count)) random_count = 12;
    write_gap_pct = 20;
    push_gap_pct = 10;
    credit_delay_min = 40;
    credit_delay_max = 400;
    if ($test$plusargs("fast")) begin
      write_gap_pct = 0;
      push_gap_pct = 0;
      credit_delay_min = 20;
      credit_delay_max = 60;
    end

    directed_jobs();
    random_jobs(random_count);
    jobs[jobs.size()-1].prefetch_next = 1'b0;
    build_stream();

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    fork
      writer();
      pusher();
    join_none

    idle_since = cycle;
    last_progress = 0;
    while (!(writer_done && expect_q.size() == 0 && push_q.size() == 0 &&
             credit_outstanding == 0 && ring_free == RingWords && busy == '0)) begin
      @(negedge clk);
      if (frames_seen + tokens_seen + drops_seen != last_progress) begin
        last_progress = frames_seen + tokens_seen + drops_seen;
        idle_since = cycle;
      end
      if (cycle - idle_since > TimeoutCycles) begin
        $error("no progress for %0d cycles: %0d items expected, head %0d, ring free %0d",
               TimeoutCycles, expect_q.size(), expect_q.size() > 0 ? expect_q[0] : -1, ring_free);
        errors++;
        if (expect_q.size() > 0) begin
          seg_rec_t h;
          h = segs[expect_q[0]];
          $display("head: kind %0d job %0d slot %0d group %0d index %0d err %0d killed %0d",
                   h.kind, h.job, jobs[h.job].slot, h.group, h.index, h.err, job_killed(h.job));
        end
        $display("credit outstanding %0d, busy %b, kill %b", credit_outstanding, busy, kill);
        for (int k = 0; k < Bpus; k++) begin
          $display("unit %0d busy %0d: halves %0d(%0d,%0d) %0d(%0d,%0d)", k, unit_busy[k],
                   half_valid[k][0], half_slot[k][0], half_group[k][0], half_valid[k][1],
                   half_slot[k][1], half_group[k][1]);
        end
        break;
      end
    end

    repeat (20) @(negedge clk);
    if (tokens_seen != jobs.size()) begin
      $error("%0d end-of-job tokens for %0d jobs", tokens_seen, jobs.size());
      errors++;
    end
    $display(
        "lane feeder: %0d jobs, %0d segments, %0d frames, %0d tokens, %0d dropped, %0d back-to-back, %0d cycles",
        jobs.size(), segs.size(), frames_seen, tokens_seen, drops_seen, back_to_back, cycle);
    if (errors != 0) begin
      $error("FAIL: %0d errors", errors);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
