module tb;
  import lup_pkg::*;

  localparam cfg_t Cfg = CfgFr2;
  localparam int BpuLatency = 240;
  localparam int HSegsPerGroup = 2;

  `include "lane_feeder_bench.svh"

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
      for (int c = 0; c < jobs[j].columns; c++) begin
        tag.lane_mask[c] = tag.bpu_lo_valid;
        tag.lane_mask[Lanes/2+c] = tag.bpu_hi_valid;
      end
    end
    return tag;
  endfunction

  // an H frame carries the low unit's columns from lane 0 and the high unit's from lane 8
  function automatic int lane_vector(int id, int l);
    if (segs[id].kind == SegH && l >= Lanes / 2) return jobs[segs[id].job].columns + l - Lanes / 2;
    return l;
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

  // an H frame carries one or two units' matrices
  function automatic int h_seg_beats(int j, int g, int h);
    int served;
    served = int'(unit_serves(j, g, h_lo_unit(j, h))) + int'(unit_serves(j, g, h_hi_unit(j, h)));
    return 2 * jobs[j].columns * served;
  endfunction

  function automatic void add_h(int j, int g);
    for (int h = 0; h < h_frames(j, g); h++) add_seg(j, SegH, g, h);
  endfunction

  // a segment that a lane frame can still stand for
  function automatic bit lane_candidate(int id);
    return segs[id].kind != SegEoj && !segs[id].err;
  endfunction

  function automatic bit lane_frame_ready(int id, longint decision);
    bit ready;
    if (segs[id].kind == SegY) return y_could_issue(id, decision);
    ready = 1'b1;
    for (int k = 0; k < Bpus; k++) begin
      if (targets_of(id) & (1 << k)) ready &= unit_could_take(k, decision);
    end
    return ready;
  endfunction

  function automatic void lane_frame_issued(int id);
    if (segs[id].kind == SegY) begin
      issue_y(id);
    end else begin
      for (int k = 0; k < Bpus; k++) begin
        if (targets_of(id) & (1 << k)) issue_h(k, segs[id].job, segs[id].group, BpuLatency);
      end
    end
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

  function automatic bit drained();
    return writer_done && y_expect.size() == 0 && y_push_q.size() == 0 &&
        credit_outstanding == 0 && y_free == YRingWords && busy == '0;
  endfunction

  function automatic int progress();
    return frames_seen + tokens_seen + y_drops_seen;
  endfunction

  function automatic void report_stall();
    $error("no progress for %0d cycles: %0d items expected, head %0d, ring free %0d",
           TimeoutCycles, y_expect.size(), y_expect.size() > 0 ? y_expect[0] : -1, y_free);
    show_y_head("head");
  endfunction

  initial begin
    int random_count;
    init_bench();
    if (!$value$plusargs("jobs=%d", random_count)) random_count = 12;
    if ($test$plusargs("fast")) begin
      write_gap_pct = 0;
      push_gap_pct = 0;
      credit_delay_min = 20;
      credit_delay_max = 60;
    end

    prepare_jobs(random_count);

    release_reset();

    fork
      writer();
      y_pusher();
    join_none

    run_to_end();
    check_tokens();
    $display(
        "lane feeder: %0d jobs, %0d segments, %0d frames, %0d tokens, %0d dropped, %0d back-to-back, %0d cycles",
        jobs.size(), segs.size(), frames_seen, tokens_seen, y_drops_seen, back_to_back, cycle);
    report();
    $finish;
  end

endmodule
