module tb;
  import lup_pkg::*;

  localparam cfg_t Cfg = CfgFr2;
  localparam int BpuLatency = 240;
  localparam int HSegsPerGroup = 2;

  `include "lane_feeder_bench.svh"

  int drops_seen;

  function automatic void queue_segment(int id);
    y_expect.push_back(id);
    y_push_q.push_back(id);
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

  // lane monitor
  int         cur_id;
  int         beat;
  frame_tag_t cur_tag;
  longint     last_eof;
  int         last_id;
  longint     last_sof;

  // pop expected items that the feeder may drop until the observed item is found
  function automatic int match_expected(bit is_token, frame_tag_t tag, int token_slot,
                                        output bit skipped);
    skipped = 1'b0;
    while (y_expect.size() > 0) begin
      int id;
      id = y_expect[0];
      if (!is_token && segs[id].kind != SegEoj && !segs[id].err && expected_tag(id) == tag) begin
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

  initial begin
    int random_count;
    longint idle_since;
    int last_progress;
    init_bench();
    cur_id = -1;
    beat = 0;
    last_id = -1;
    last_eof = 0;
    last_sof = 0;
    if (!$value$plusargs("jobs=%d", random_count)) random_count = 12;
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
      y_pusher();
    join_none

    idle_since = cycle;
    last_progress = 0;
    while (!(writer_done && y_expect.size() == 0 && y_push_q.size() == 0 &&
             credit_outstanding == 0 && y_free == YRingWords && busy == '0)) begin
      @(negedge clk);
      if (frames_seen + tokens_seen + drops_seen != last_progress) begin
        last_progress = frames_seen + tokens_seen + drops_seen;
        idle_since = cycle;
      end
      if (cycle - idle_since > TimeoutCycles) begin
        $error("no progress for %0d cycles: %0d items expected, head %0d, ring free %0d",
               TimeoutCycles, y_expect.size(), y_expect.size() > 0 ? y_expect[0] : -1, y_free);
        errors++;
        if (y_expect.size() > 0) begin
          seg_rec_t h;
          h = segs[y_expect[0]];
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
