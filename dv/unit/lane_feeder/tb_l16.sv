module tb_l16;
  import lup_pkg::*;

  localparam cfg_t Cfg = CfgL16;
  localparam int BpuLatencyMin = 200;
  localparam int BpuLatencyMax = 560;
  localparam int HSegsPerGroup = 4;

  `include "lane_feeder_bench.svh"

  int h_back_to_back;
  int credit_stalls;

  // one H segment a basepoint
  function automatic int h_seg_beats(int j, int g, int k);
    return 2 * jobs[j].columns;
  endfunction

  function automatic void add_h(int j, int g, int d);
    for (int k = 0; k < Bpus; k++) begin
      if (unit_serves(j, g, k)) add_seg(j, SegH, g, k, d);
    end
  endfunction

  function automatic bit h_frame_matches(int id, frame_tag_t tag, int bpu);
    return bpu == unit_of(segs[id].job, segs[id].index, h_pair_expected(id)) &&
        int'(tag.slot) == jobs[segs[id].job].slot && int'(tag.group) == segs[id].group &&
        int'(tag.set) == segs[id].set;
  endfunction

  function automatic void lane_h_issued(int id, frame_tag_t tag);
    $error("H frame on the lane path of the 16-layer build");
    errors++;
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
  int         h_id;
  int         h_beat;
  frame_tag_t h_tag;
  int         h_bpu;
  longint     h_last_eof;
  int         h_last_id;
  longint     h_last_sof;

  task automatic check_h_gap(int id, longint sof);
    longint decision;
    bit ready;
    decision = h_last_eof - 1;
    ready = segs[id].accept_time <= h_last_sof + 8 && unit_could_take(h_bpu, decision);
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
          h_tag = '0;
          h_tag.slot = mx.slot;
          h_tag.group = mx.group;
          h_tag.set = mx.set;
          h_bpu = int'(mx.bpu);
          h_id = match_h(h_tag, h_bpu, skipped);
          if (h_id < 0) begin
            $error("unexpected H frame: unit %0d slot %0d group %0d set %0d", mx.bpu, mx.slot,
                   mx.group, mx.set);
            errors++;
          end else begin
            int pair;
            pair = int'(jobs[segs[h_id].job].stride15 && h_bpu != segs[h_id].index);
            frame_started(1'b1);
            if (h_last_id >= 0 && !skipped) check_h_gap(h_id, cycle);
            h_frame_seen(h_id, pair, 1 << h_bpu, longint'($urandom_range(
                         BpuLatencyMax, BpuLatencyMin)));
            h_last_sof = cycle;
          end
        end else if (h_beat == 0) begin
          $error("H frame without sof");
          errors++;
        end

        if (int'(mx.bpu) != h_bpu || mx.slot != h_tag.slot || mx.group != h_tag.group ||
            mx.set != h_tag.set) begin
          $error("unit, slot, group or set changed inside an H frame at row %0d", h_beat);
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

  // Job 1 is the first at stride 15, so its partial last group takes the pair {1, 2}. Job 2
  // loses its first H segment to a read error, job 4 is killed with H and Y segments staged,
  // job 5 before any, and job 6 loses a Y segment to a read error. Jobs 6 and 7 have a set at
  // every symbol, job 9 is killed while its sets' H frames are in the units.
  function automatic void directed_jobs();
    add_job(0, 3, 16, 4, 16, 1'b0, -1, -1, 0);
    add_job(1, 2, 12, 3, 3, 1'b1, -1, -1, 0);
    add_job(0, 2, 12, 2, 5, 1'b0, -1, 0, 'b10);
    add_job(1, 1, 4, 13, 1, 1'b0, -1, -1, 0);
    add_job(0, 3, 16, 3, 16, 1'b1, 7, -1, 'b110);
    add_job(1, 2, 8, 2, 2, 1'b0, 0, -1, 0);
    add_job(0, 2, 8, 13, 9, 1'b1, -1, 3, 'h1ffe);
    add_job(1, 2, 16, 13, 16, 1'b0, -1, -1, 'h1ffe);
    add_job(0, 4, 16, 1, 12, 1'b0, -1, -1, 0);
    add_job(1, 3, 16, 13, 16, 1'b0, 14, -1, 'h0924);
  endfunction

  initial begin
    init_bench();
    h_id = -1;
    h_beat = 0;
    h_last_id = -1;
    h_last_eof = 0;
    h_last_sof = 0;
    h_back_to_back = 0;
    credit_stalls = 0;

    run_bench();
    if (credit_stalls == 0) begin
      $error("the LLR queue credit never ran short");
      errors++;
    end
    $display(
        "lane feeder, 16 layers: %0d jobs, %0d segments, %0d Y frames, %0d H frames, %0d tokens",
        jobs.size(), segs.size(), frames_seen, h_frames_seen, tokens_seen);
    $display("dropped %0d Y and %0d H segments, %0d Y and %0d H frames back-to-back", y_drops_seen,
             h_drops_seen, back_to_back, h_back_to_back);
    $display("%0d cycles short of credit, %0d cycles", credit_stalls, cycle);
    report();
    $finish;
  end

endmodule
