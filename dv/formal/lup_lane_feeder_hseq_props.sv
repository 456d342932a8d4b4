module lup_lane_feeder_hseq_props
  import lup_pkg::*;
#(
  parameter int unsigned QueueDepth = 4,
  parameter int unsigned QueuePtrWidth = $clog2(QueueDepth),
  parameter int unsigned BeatsWidth = SegBeatsWidth
) (
  input logic                     clk_i,
  input logic                     rst_ni,
  input logic                     seg_valid_i,
  input logic                     seg_ready_o,
  input seg_t                     seg_i,
  input logic [         Bpus-1:0] bpu_done_i,
  input logic                     load_done_i,
  input logic                     load_done_word_i,
  input logic                     free_valid_o,
  input logic [  HStgAddrWidth:0] free_words_o,
  input logic                     issue,
  input logic [         Bpus-1:0] issue_targets,
  input logic [         Bpus-1:0] design_busy,
  input logic                     nxt_valid,
  input logic                     nxt_loading,
  input logic [   BeatsWidth-1:0] nxt_beats,
  input logic                     cur_valid,
  input logic [  AntIdxWidth-1:0] cur_count,
  input logic                     cur_loading,
  input logic [   BeatsWidth-1:0] cur_beats,
  input seg_t                     queue_mem       [QueueDepth],
  input logic [QueuePtrWidth-1:0] queue_rd_ptr,
  input logic [QueuePtrWidth-1:0] queue_wr_ptr,
  input logic [  QueuePtrWidth:0] queue_count
);

  localparam int unsigned HeldWidth = HStgAddrWidth + 4;
  localparam logic [AntIdxWidth-1:0] LastIndex = AntIdxWidth'(Antennas - 1);

  typedef logic [HeldWidth-1:0] held_t;

  // H ring words handed to the sequencer and not yet returned, counted apart from the design
  held_t                   held_q;
  held_t                   held_in_design;
  held_t                   pushed;
  held_t                   freed;

  // units given an H frame and not yet done
  logic  [       Bpus-1:0] unit_busy_q;
  logic  [       Bpus-1:0] aimed;

  // frame on the port in the cycle before
  logic                    mid_frame_q;
  logic  [AntIdxWidth-1:0] count_q;

  assign pushed = (seg_valid_i && seg_ready_o) ? held_t'(seg_i.beats) : '0;
  assign freed  = free_valid_o ? held_t'(free_words_o) : '0;
  assign aimed  = issue ? issue_targets : '0;

  // units given an H frame and not yet done
  lup_bpu_busy_props u_busy (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .aimed_i(aimed),
    .done_i (bpu_done_i),
    .busy_o (unit_busy_q)
  );

  // words of every segment in the queue, the next frame, the frame still loading and the return
  // in flight
  logic queue_legal;

  // The queue depth is a power of two, so its pointers wrap by width alone.
  always_comb begin
    held_in_design = freed;
    held_in_design += nxt_valid ? held_t'(nxt_beats) : '0;
    held_in_design += cur_loading ? held_t'(cur_beats) : '0;
    queue_legal = queue_count <= (QueuePtrWidth + 1)'(QueueDepth) &&
        (!seg_ready_o || queue_count != (QueuePtrWidth + 1)'(QueueDepth)) &&
        queue_wr_ptr == queue_rd_ptr + QueuePtrWidth'(queue_count);
    for (int i = 0; i < QueueDepth; i++) begin
      if ((QueuePtrWidth + 1)'(i) < queue_count) begin
        held_in_design += held_t'(queue_mem[queue_rd_ptr+QueuePtrWidth'(i)].beats);
      end
    end
  end

  if (QueueDepth != 2 ** QueuePtrWidth) begin : g_bad_depth
    $error("lup_lane_feeder_hseq_props: queue depth %0d is not a power of two", QueueDepth);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q      <= '0;
      mid_frame_q <= 1'b0;
      count_q     <= '0;
    end else begin
      held_q      <= held_q + pushed - freed;
      mid_frame_q <= cur_valid && cur_count != LastIndex;
      count_q     <= cur_count;
    end
  end

  // segments are held until taken
  lup_stream_props #(
    .data_t(seg_t)
  ) u_seg_stream (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(seg_valid_i),
    .ready_i(seg_ready_o),
    .data_i (seg_i)
  );

  lup_reset_props u_reset (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .settled_o()
  );

`ifdef FORMAL
  // Segments hold one or two basepoints of up to 32 words, and the loader reports a word only
  // for the load that waits for it.
  always_comb begin
    if (rst_ni) begin
      if (seg_valid_i) begin
        assume (seg_i.beats != '0 && seg_i.beats <= BeatsWidth'(2 * Lanes));
      end
      if (load_done_i) begin
        assume (load_done_word_i ? cur_loading : nxt_loading);
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (queue_legal);

      // the design's busy units are those of the model
      assert (design_busy == unit_busy_q);

      // a frame holds the port for 64 consecutive rows, and the next one starts after its last
      if (mid_frame_q) begin
        assert (cur_valid && cur_count == count_q + 1'b1);
      end
      assert (!issue || !cur_valid || cur_count == LastIndex);
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (issue && queue_count > 1);
      cover (free_valid_o && (bpu_done_i != '0));
      cover (freed != '0 && unit_busy_q == '0);
    end
  end
`else
  int unsigned h_frames = 0;
  int unsigned frees = 0;

  // counted across resets, for the report at the end
  always @(posedge clk_i) begin
    if (rst_ni) begin
      h_frames <= h_frames + int'(issue);
      frees    <= frees + int'(free_valid_o);
    end
  end

  // a run without H frames or returned words has not exercised the properties
  final begin
    $display("H sequencer properties: %0d H frames and %0d returns checked", h_frames, frees);
    if (h_frames == 0 || frees == 0) begin
      $error("no H frame or no returned words");
    end
  end

  // verilog_format: off
  held_balanced_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    held_q == held_in_design && freed <= held_q);

  busy_matches_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    design_busy == unit_busy_q);

  frame_whole_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    mid_frame_q |-> cur_valid && cur_count == count_q + 1'b1);

  issue_after_last_row_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue |-> !cur_valid || cur_count == LastIndex);

  // the bench must keep the assumptions of the proof

  load_done_awaited_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_done_i |-> (load_done_word_i ? cur_loading : nxt_loading));
  // verilog_format: on
`endif

endmodule
