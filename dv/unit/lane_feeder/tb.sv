module tb;
  import lup_pkg::*;

  localparam cfg_t Cfg = CfgFr2;
  localparam int BpuLatency = 240;
  localparam int HSegsPerGroup = 2;
  localparam int HLoadCycles = 40;

  `include "lane_feeder_bench.svh"

  int     h_behind_hits;
  longint h_last_sof;

  // a stride-5 frame h carries units 2h and 2h + 1, a stride-15 frame the pair's two units
  function automatic int h_lo_role(int j, int h);
    return jobs[j].stride15 ? 0 : 2 * h;
  endfunction

  function automatic int h_hi_role(int j, int h);
    return jobs[j].stride15 ? Bpus - 1 : 2 * h + 1;
  endfunction

  function automatic int h_frames(int j, int g);
    if (jobs[j].stride15) return 1;
    return (group_lanes(j, g) > 10) ? 2 : 1;
  endfunction

  function automatic frame_tag_t expected_h_tag(int id, int pair);
    frame_tag_t tag;
    seg_rec_t s;
    int j;
    s = segs[id];
    j = s.job;
    tag = '0;
    tag.kind = FrameH;
    tag.slot = slot_t'(jobs[j].slot);
    tag.group = group_t'(s.group);
    tag.set = set_t'(s.set);
    tag.index = SymWidth'(s.index);
    tag.stride15 = jobs[j].stride15;
    tag.beamspace = jobs[j].beamspace;
    tag.pair = 1'(pair);
    tag.bpu_lo = BpuIdxWidth'(unit_of(j, h_lo_role(j, s.index), pair));
    tag.bpu_hi = BpuIdxWidth'(unit_of(j, h_hi_role(j, s.index), pair));
    tag.bpu_lo_valid = unit_serves(j, s.group, h_lo_role(j, s.index));
    tag.bpu_hi_valid = unit_serves(j, s.group, h_hi_role(j, s.index));
    for (int c = 0; c < jobs[j].columns; c++) begin
      tag.lane_mask[c] = tag.bpu_lo_valid;
      tag.lane_mask[Lanes/2+c] = tag.bpu_hi_valid;
    end
    return tag;
  endfunction

  function automatic bit h_frame_matches(int id, frame_tag_t tag, int bpu);
    return expected_h_tag(id, h_pair_expected(id)) == tag;
  endfunction

  function automatic int h_units(int id, int pair);
    frame_tag_t tag;
    int targets;
    tag = expected_h_tag(id, pair);
    targets = 0;
    if (tag.bpu_lo_valid) targets |= 1 << tag.bpu_lo;
    if (tag.bpu_hi_valid) targets |= 1 << tag.bpu_hi;
    return targets;
  endfunction

  // an H frame carries the low unit's columns from lane 0 and the high unit's from lane 8
  function automatic int lane_vector(int id, int l);
    if (segs[id].kind == SegH && l >= Lanes / 2) return jobs[segs[id].job].columns + l - Lanes / 2;
    return l;
  endfunction

  // an H frame carries one or two units' matrices
  function automatic int h_seg_beats(int j, int g, int h);
    int served;
    served = int'(unit_serves(j, g, h_lo_role(j, h))) + int'(unit_serves(j, g, h_hi_role(j, h)));
    return 2 * jobs[j].columns * served;
  endfunction

  function automatic void add_h(int j, int g, int d);
    for (int h = 0; h < h_frames(j, g); h++) add_seg(j, SegH, g, h, d);
  endfunction

  function automatic bit h_could_issue(int id, longint decision);
    int targets;
    bit ready;
    targets = h_units(id, h_pair_expected(id));
    ready   = 1'b1;
    for (int k = 0; k < Bpus; k++) begin
      if (targets & (1 << k)) ready &= unit_could_take(k, decision);
    end
    return ready;
  endfunction

  function automatic bit lane_frame_ready(int id, longint decision);
    if (segs[id].kind == SegY) return y_could_issue(id, decision);
    return h_could_issue(id, decision);
  endfunction

  // A Y frame must not start while the next H frame was staged long before and its units were
  // idle, because H frames go first.
  function automatic void lane_frame_issued(int id);
    if (h_expect.size() > 0) begin
      int h;
      h = h_expect[0];
      if (!droppable(
              h
          ) && segs[h].accept_time > 0 && segs[h].accept_time < cycle - HLoadCycles &&
              h_last_sof < cycle - Antennas - HLoadCycles && h_could_issue(
              h, cycle - 3
          )) begin
        $error("Y frame %0d issued while H frame %0d was ready", id, h);
        errors++;
      end
    end
    issue_y(id);
  endfunction

  // an H frame whose units went idle while a Y frame held the lane, issued right after it
  function automatic void lane_h_issued(int id, frame_tag_t tag);
    int targets;
    bit waited;
    targets = h_units(id, int'(tag.pair));
    waited = lane_last_id >= 0 && segs[lane_last_id].kind == SegY && cycle == lane_last_eof + 1 &&
        segs[id].accept_time < lane_last_sof;
    for (int k = 0; k < Bpus; k++) begin
      if (targets & (1 << k)) waited &= unit_free_since[k] > lane_last_sof;
    end
    if (waited) h_behind_hits++;
    h_frame_seen(id, int'(tag.pair), targets, BpuLatency);
    h_last_sof = cycle;
  endfunction

  // Job 1 is the first at stride 15, so its partial last group takes the pair {1, 2}. Jobs 6
  // and 7 have a set at every symbol, job 8 is killed while its sets' H frames are in the units.
  function automatic void directed_jobs();
    add_job(0, 3, 16, 4, 8, 1'b0, -1, -1, 0);
    add_job(1, 2, 12, 3, 3, 1'b1, -1, -1, 0);
    add_job(0, 2, 12, 2, 5, 1'b0, -1, 4, 'b10);
    add_job(1, 1, 4, 13, 1, 1'b0, -1, -1, 0);
    add_job(0, 3, 16, 3, 8, 1'b1, 7, -1, 'b110);
    add_job(1, 2, 8, 2, 2, 1'b0, 0, -1, 0);
    add_job(0, 2, 8, 13, 7, 1'b1, -1, -1, 'h1ffe);
    add_job(1, 2, 16, 13, 8, 1'b0, -1, -1, 'h1ffe);
    add_job(0, 3, 16, 13, 8, 1'b0, 12, -1, 'h0924);
    add_job(1, 3, 16, 13, 8, 1'b1, -1, -1, 'h0080);
  endfunction

  initial begin
    init_bench();
    h_behind_hits = 0;
    h_last_sof = 0;
    if ($test$plusargs("fast")) begin
      write_gap_pct = 0;
      push_gap_pct = 0;
      credit_delay_min = 20;
      credit_delay_max = 60;
    end

    run_bench();
    if (h_behind_hits == 0) begin
      $error("no H frame waited behind a Y frame on the lane path");
      errors++;
    end
    $display(
        "lane feeder: %0d jobs, %0d segments, %0d Y frames, %0d H frames, %0d tokens, %0d cycles",
        jobs.size(), segs.size(), frames_seen, h_frames_seen, tokens_seen, cycle);
    $display("dropped %0d Y and %0d H segments, %0d frames back-to-back, %0d H frames behind Y",
             y_drops_seen, h_drops_seen, back_to_back, h_behind_hits);
    report();
    $finish;
  end

endmodule
