module tb_l16;
  import lup_pkg::*;

  localparam cfg_t Cfg = CfgL16;
  localparam int BpuLatencyMin = 200;
  localparam int BpuLatencyMax = 560;
  localparam int HSegsPerGroup = 4;

  `include "lane_feeder_bench.svh"

  int h_expect       [$];
  int h_push_q       [$];
  int h_frames_seen;
  int h_drops_seen;
  int h_back_to_back;
  int cover_hits;
  int credit_stalls;

  function automatic void queue_segment(int id);
    if (segs[id].kind == SegH) begin
      h_expect.push_back(id);
      h_push_q.push_back(id);
    end else begin
      y_expect.push_back(id);
      y_push_q.push_back(id);
    end
  endfunction

  function automatic frame_tag_t expected_tag(int id);
    frame_tag_t tag;
    seg_rec_t s;
    int j;
    s = segs[id];
    j = s.job;
    tag = '0;
    tag.kind = FrameY;
    tag.slot = slot_t'(jobs[j].slot);
    tag.group = group_t'(s.group);
    tag.index = SymWidth'(s.index);
    tag.stride15 = jobs[j].stride15;
    tag.beamspace = jobs[j].beamspace;
    for (int l = 0; l < Lanes; l++) tag.lane_mask[l] = l < group_lanes(j, s.group);
    tag.last = s.index == jobs[j].nsym - 1;
    return tag;
  endfunction

  // one H segment a basepoint
  function automatic int h_seg_beats(int j, int g, int k);
    return 2 * jobs[j].columns;
  endfunction

  function automatic void add_h(int j, int g);
    for (int k = 0; k < Bpus; k++) begin
      if (unit_serves(j, g, k)) add_seg(j, SegH, g, k);
    end
  endfunction

  // a segment that can no longer be issued, so a frame of a later job with the same tag is not
  // taken for it
  function automatic bit surely_dropped(int id);
    if (segs[id].kind == SegEoj) return 1'b0;
    return segs[id].err || (job_killed(
        segs[id].job
    ) && cycle > kill_time[segs[id].job] + KillSlack);
  endfunction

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
      hseg_valid = 1'b0;
      hseg = '0;
    end
  endtask

  // a segment that a lane frame can still stand for
  function automatic bit lane_candidate(int id);
    return segs[id].kind == SegY && !surely_dropped(id);
  endfunction

  function automatic int match_h(int bpu, int slot, int group, output bit skipped);
    skipped = 1'b0;
    while (h_expect.size() > 0) begin
      int id;
      id = h_expect[0];
      if (!surely_dropped(
              id
          ) && segs[id].index == bpu && jobs[segs[id].job].slot == slot &&
              segs[id].group == group) begin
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

  function automatic bit h_left_droppable();
    foreach (h_expect[i]) begin
      if (!droppable(h_expect[i])) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit lane_frame_ready(int id, longint decision);
    return y_could_issue(id, decision);
  endfunction

  function automatic void lane_frame_issued(int id);
    int users;
    users = jobs[segs[id].job].users;
    if (credit_hist[cycle-3] < users) begin
      $error("Y frame of %0d users issued with %0d credits", users, credit_hist[cycle-3]);
      errors++;
    end
    issue_y(id);
  endfunction

  function automatic int lane_vector(int id, int l);
    return l;
  endfunction

  // matrix port monitor
  int     h_id;
  int     h_beat;
  int     h_bpu;
  int     h_slot;
  int     h_group;
  longint h_last_eof;
  int     h_last_id;
  longint h_last_sof;

  // a Y frame of an earlier group of the same job taken by the feeder and not yet issued
  function automatic bit y_waiting_before(int id, longint limit);
    foreach (y_expect[i]) begin
      int y;
      y = y_expect[i];
      if (segs[y].kind == SegY && !droppable(
              y
          ) && segs[y].job == segs[id].job && segs[y].group < segs[id].group &&
              segs[y].accept_time > 0 && segs[y].accept_time <= limit) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic check_h_gap(int id, longint sof);
    longint decision;
    bit ready;
    int k;
    decision = h_last_eof - 1;
    k = segs[id].index;
    ready = segs[id].accept_time <= h_last_sof + 8 && unit_could_take(k, decision);
    if (ready && sof != h_last_eof + 1) begin
      $error("idle cycles before H frame %0d: sof at %0d, previous eof at %0d", id, sof,
             h_last_eof);
      errors++;
    end
    if (sof == h_last_eof + 1) h_back_to_back++;
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      if (mx.valid) begin
        if (mx.sof) begin
          bit skipped;
          if (h_beat != 0) begin
            $error("H frame started after %0d rows of the previous one", h_beat);
            errors++;
          end
          h_bpu   = int'(mx.bpu);
          h_slot  = int'(mx.slot);
          h_group = int'(mx.group);
          h_id    = match_h(h_bpu, h_slot, h_group, skipped);
          if (h_id < 0) begin
            $error("unexpected H frame: unit %0d slot %0d group %0d", mx.bpu, mx.slot, mx.group);
            errors++;
          end else begin
            int j;
            j = segs[h_id].job;
            h_frames_seen++;
            if (job_killed(j) && cycle > kill_time[j] + KillSlack) begin
              $error("H frame of killed job %0d issued %0d cycles after the kill", j,
                     cycle - kill_time[j]);
              errors++;
            end
            if (h_last_id >= 0 && !skipped) check_h_gap(h_id, cycle);
            if (y_waiting_before(h_id, cycle - 3)) cover_hits++;
            issue_h(h_bpu, j, segs[h_id].group, longint'($urandom_range(BpuLatencyMax, BpuLatencyMin
                    )));
            h_last_sof = cycle;
          end
        end else if (h_beat == 0) begin
          $error("H frame without sof");
          errors++;
        end

        if (int'(mx.bpu) != h_bpu || int'(mx.slot) != h_slot || int'(mx.group) != h_group) begin
          $error("unit, slot or group changed inside an H frame at row %0d", h_beat);
          errors++;
        end
        if (mx.sof != (h_beat == 0) || mx.eof != (h_beat == FrameBeats - 1)) begin
          $error("sof or eof misplaced at row %0d of an H frame", h_beat);
          errors++;
        end

        if (h_id >= 0) begin
          for (int c = 0; c < Users; c++) begin
            cplx16_t exp_data;
            exp_data = (c < jobs[segs[h_id].job].columns) ? staged_sample(h_id, c, h_beat) : '0;
            if (mx.row[c] !== exp_data) begin
              $error("H frame %0d column %0d antenna %0d: got %h expected %h", h_id, c, h_beat,
                     mx.row[c], exp_data);
              errors++;
            end
          end
        end

        h_beat++;
        if (mx.eof) begin
          h_beat = 0;
          h_last_eof = cycle;
          h_last_id = h_id;
        end
      end else begin
        if (h_beat != 0) begin
          $error("H frame interrupted after %0d rows", h_beat);
          errors++;
          h_beat = 0;
        end
        if (mx.sof || mx.eof || mx.row != '0) begin
          $error("matrix port not quiet between frames");
          errors++;
        end
      end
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

  // cycles in which the Y frame at the head waits for credit
  always @(negedge clk) begin
    if (rst_n) begin
      if (y_expect.size() > 0) begin
        int id;
        id = y_expect[0];
        if (segs[id].kind == SegY && segs[id].accept_time > 0 && !droppable(
                id
            ) && credit_hist[cycle] < jobs[segs[id].job].users) begin
          credit_stalls++;
        end
      end
    end
  end

  // Job 2 loses its first H segment to a read error, job 4 is killed with H and Y segments
  // staged, job 5 before any, and job 6 loses a Y segment to a read error.
  function automatic void directed_jobs();
    add_job(0, 3, 16, 4, 16, 1'b0, -1, -1, 1'b1);
    add_job(1, 2, 12, 3, 3, 1'b1, -1, -1, 1'b0);
    add_job(0, 2, 12, 2, 5, 1'b0, -1, 0, 1'b0);
    add_job(1, 1, 4, 13, 1, 1'b0, -1, -1, 1'b1);
    add_job(0, 3, 16, 3, 16, 1'b1, 7, -1, 1'b0);
    add_job(1, 2, 8, 2, 2, 1'b0, 0, -1, 1'b0);
    add_job(0, 2, 8, 13, 9, 1'b1, -1, 3, 1'b1);
    add_job(1, 2, 16, 13, 16, 1'b0, -1, -1, 1'b0);
    add_job(0, 4, 16, 1, 12, 1'b0, -1, -1, 1'b0);
  endfunction

  function automatic bit drained();
    return writer_done && y_expect.size() == 0 && h_left_droppable() && y_push_q.size() == 0 &&
        h_push_q.size() == 0 && credit_outstanding == 0 && y_free == YRingWords &&
        h_free == HRingWords && busy == '0;
  endfunction

  function automatic int progress();
    return frames_seen + h_frames_seen + tokens_seen + y_drops_seen + h_drops_seen;
  endfunction

  function automatic void report_stall();
    $error("no progress for %0d cycles: %0d Y and %0d H items expected, rings free %0d and %0d",
           TimeoutCycles, y_expect.size(), h_expect.size(), y_free, h_free);
    show_y_head("Y head");
    if (h_expect.size() > 0) begin
      seg_rec_t s;
      s = segs[h_expect[0]];
      $display("H head: job %0d slot %0d group %0d unit %0d err %0d killed %0d", s.job,
               jobs[s.job].slot, s.group, s.index, s.err, job_killed(s.job));
    end
  endfunction

  initial begin
    int random_count;
    init_bench();
    h_id = -1;
    h_beat = 0;
    h_last_id = -1;
    h_last_eof = 0;
    h_last_sof = 0;
    if (!$value$plusargs("jobs=%d", random_count)) random_count = 12;

    prepare_jobs(random_count);

    release_reset();

    fork
      writer();
      y_pusher();
      h_pusher();
    join_none

    run_to_end();

    // the H segments of a killed job that no later frame passed were dropped if their words came back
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
    if (cover_hits == 0) begin
      $error("no H frame was issued while Y frames of an earlier group waited");
      errors++;
    end
    if (credit_stalls == 0) begin
      $error("the LLR queue credit never ran short");
      errors++;
    end
    $display(
        "lane feeder, 16 layers: %0d jobs, %0d segments, %0d Y frames, %0d H frames, %0d tokens",
        jobs.size(), segs.size(), frames_seen, h_frames_seen, tokens_seen);
    $display("dropped %0d Y and %0d H segments, %0d Y and %0d H frames back-to-back", y_drops_seen,
             h_drops_seen, back_to_back, h_back_to_back);
    $display("%0d H frames ahead of earlier Y frames", cover_hits);
    $display("%0d cycles short of credit, %0d cycles", credit_stalls, cycle);
    report();
    $finish;
  end

endmodule
