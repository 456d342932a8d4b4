module lup_lane_feeder_props
  import lup_pkg::*;
#(
  parameter int unsigned CreditWidth = 8,
  parameter logic [CreditWidth-1:0] CreditStart = CreditWidth'(LlrQueueEntries),
  parameter int unsigned QueueDepth = 4,
  parameter int unsigned QueuePtrWidth = $clog2(QueueDepth)
) (
  input logic                           clk_i,
  input logic                           rst_ni,
  input logic                           seg_valid_i,
  input logic                           seg_ready_o,
  input seg_t                           seg_i,
  input logic       [         Bpus-1:0] bpu_done_i,
  input logic                           llr_credit_valid_i,
  input logic       [ UserCntWidth-1:0] llr_credit_i,
  input logic                           beat_valid_o,
  input logic                           beat_sof_o,
  input frame_tag_t                     beat_tag_o,
  input logic       [  CreditWidth-1:0] credit_q,
  input logic       [  CreditWidth-1:0] credit_take,
  input logic       [         Bpus-1:0] design_busy,
  input logic                           nxt_valid,
  input seg_kind_e                      nxt_kind,
  input frame_tag_t                     nxt_tag,
  input logic       [         Bpus-1:0] nxt_targets,
  input seg_t                           queue_mem         [QueueDepth],
  input logic       [QueuePtrWidth-1:0] queue_rd_ptr,
  input logic       [QueuePtrWidth-1:0] queue_wr_ptr,
  input logic       [  QueuePtrWidth:0] queue_count
);

  localparam int unsigned OwedWidth = CreditWidth + 1;

  typedef logic [OwedWidth-1:0] owed_t;

  // LLR queue entries handed out and not yet returned, counted apart from the design
  owed_t owed_q;
  logic [UserCntWidth-1:0] give;

  assign give = llr_credit_valid_i ? llr_credit_i : '0;

  // H frames aimed at basepoint units, and the units still busy with one
  logic [Bpus-1:0] aimed;
  logic [Bpus-1:0] unit_busy_q;

  function automatic logic [Bpus-1:0] targets_of(frame_tag_t tag);
    logic [Bpus-1:0] targets;
    targets = '0;
    if (tag.bpu_lo_valid) begin
      targets[tag.bpu_lo] = 1'b1;
    end
    if (tag.bpu_hi_valid) begin
      targets[tag.bpu_hi] = 1'b1;
    end
    return targets;
  endfunction

  assign aimed = (beat_valid_o && beat_sof_o && beat_tag_o.kind == FrameH) ? targets_of(
      beat_tag_o
  ) : '0;

  // units that took an H frame and have not signalled done
  lup_bpu_busy_props u_busy (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .aimed_i(aimed),
    .done_i (bpu_done_i),
    .busy_o (unit_busy_q)
  );

  // The design marks a unit busy at the issue, one cycle before the first beat, and the next
  // item carries the units of its tag. These make the property inductive.
  logic busy_consistent;
  logic kinds_legal;

  always_comb begin
    kinds_legal = !nxt_valid || nxt_kind inside {SegH, SegY, SegEoj};
    kinds_legal &= int'(queue_count) <= QueueDepth
        && (!seg_ready_o || int'(queue_count) != QueueDepth)
        && int'(queue_wr_ptr) == (int'(queue_rd_ptr) + int'(queue_count)) % QueueDepth;
    for (int i = 0; i < QueueDepth; i++) begin
      if (i < int'(queue_count)) begin
        kinds_legal &= queue_mem[(int'(queue_rd_ptr) + i) % QueueDepth].kind inside {SegH, SegY, SegEoj};
      end
    end
  end

  assign busy_consistent = design_busy == (unit_busy_q | aimed) && kinds_legal
      && (!nxt_valid || nxt_kind == SegEoj
          || (nxt_kind == SegY) == (nxt_tag.kind == FrameY))
      && (!nxt_valid || nxt_kind != SegH || nxt_targets == targets_of(
      nxt_tag
  ));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + owed_t'(credit_take) - owed_t'(give);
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
  // segments have a legal kind, and the LLR unit returns only entries it holds
  always_comb begin
    if (rst_ni) begin
      if (seg_valid_i) begin
        assume (seg_i.kind inside {SegH, SegY, SegEoj});
      end
      assume (owed_t'(give) <= owed_q);
    end
  end

  always_comb begin
    if (rst_ni) begin
      // LLR credit never below zero nor above its start
      assert (owed_t'(credit_q) + owed_q == owed_t'(CreditStart));
      assert (owed_q <= owed_t'(CreditStart));
      assert (credit_take <= credit_q);

      // the design's busy units are those of the model
      assert (busy_consistent);
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (credit_q != CreditStart && give != '0);
      cover (aimed == 4'b1001);
      cover ((unit_busy_q & bpu_done_i) != '0);
    end
  end
`else
  int unsigned h_frames = 0;
  int unsigned credit_takes = 0;

  // counted across resets, for the report at the end
  always @(posedge clk_i) begin
    if (rst_ni) begin
      h_frames     <= h_frames + int'(aimed != '0);
      credit_takes <= credit_takes + int'(credit_take != '0);
    end
  end

  // a run without H frames or credit use has not exercised the properties
  final begin
    $display("lane feeder properties: %0d H frames and %0d credit takes checked", h_frames,
             credit_takes);
    if (h_frames == 0 || credit_takes == 0) begin
      $error("no H frame or no credit use");
    end
  end

  // verilog_format: off
  credit_conserved_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    owed_t'(credit_q) + owed_q == owed_t'(CreditStart) && owed_q <= owed_t'(CreditStart));

  credit_not_negative_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    credit_take <= credit_q);

  busy_consistent_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    busy_consistent);

  // the bench must keep the assumptions of the proof
  seg_kind_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    seg_valid_i |-> seg_i.kind inside {SegH, SegY, SegEoj});

  credit_returned_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    owed_t'(give) <= owed_q);

  // verilog_format: on
`endif

endmodule
