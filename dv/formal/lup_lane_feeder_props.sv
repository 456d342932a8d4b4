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
  input logic                           llr_credit_valid_i,
  input logic       [ UserCntWidth-1:0] llr_credit_i,
  input logic                           beat_valid_o,
  input logic                           beat_sof_o,
  input frame_tag_t                     beat_tag_o,
  input logic       [  CreditWidth-1:0] credit_q,
  input logic       [  CreditWidth-1:0] credit_take,
  input logic                           nxt_valid,
  input seg_kind_e                      nxt_kind,
  input frame_tag_t                     nxt_tag,
  input seg_entry_t                     queue_mem         [QueueDepth],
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

  // Only Y segments and end-of-job markers reach this sequencer, and every frame it issues is a
  // Y frame. These make the property inductive.
  logic kinds_legal;

  always_comb begin
    kinds_legal = !nxt_valid || nxt_kind inside {SegY, SegEoj};
    kinds_legal &= !nxt_valid || nxt_kind == SegEoj || nxt_tag.kind == FrameY;
    kinds_legal &= int'(queue_count) <= QueueDepth
        && (!seg_ready_o || int'(queue_count) != QueueDepth)
        && int'(queue_wr_ptr) == (int'(queue_rd_ptr) + int'(queue_count)) % QueueDepth;
    for (int i = 0; i < QueueDepth; i++) begin
      if (i < int'(queue_count)) begin
        kinds_legal &= queue_mem[(int'(queue_rd_ptr)+i)%QueueDepth].seg.kind inside {SegY, SegEoj};
      end
    end
  end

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
        assume (seg_i.kind inside {SegY, SegEoj});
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

      // only Y frames leave the sequencer
      assert (kinds_legal);
      assert (!beat_valid_o || beat_tag_o.kind == FrameY);
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (credit_q != CreditStart && give != '0);
      cover (beat_valid_o && beat_sof_o && beat_tag_o.pair);
      cover (beat_valid_o && beat_sof_o && beat_tag_o.last && beat_tag_o.index != '1);
    end
  end
`else
  int unsigned y_frames = 0;
  int unsigned credit_takes = 0;

  // counted across resets, for the report at the end
  always @(posedge clk_i) begin
    if (rst_ni) begin
      y_frames     <= y_frames + int'(beat_valid_o && beat_sof_o);
      credit_takes <= credit_takes + int'(credit_take != '0);
    end
  end

  // a run without Y frames or credit use has not exercised the properties
  final begin
    $display("lane feeder properties: %0d Y frames and %0d credit takes checked", y_frames,
             credit_takes);
    if (y_frames == 0 || credit_takes == 0) begin
      $error("no Y frame or no credit use");
    end
  end

  // verilog_format: off
  credit_conserved_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    owed_t'(credit_q) + owed_q == owed_t'(CreditStart) && owed_q <= owed_t'(CreditStart));

  credit_not_negative_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    credit_take <= credit_q);

  kinds_legal_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    kinds_legal && (!beat_valid_o || beat_tag_o.kind == FrameY));

  // the bench must keep the assumptions of the proof
  seg_kind_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    seg_valid_i |-> seg_i.kind inside {SegY, SegEoj});

  credit_returned_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    owed_t'(give) <= owed_q);

  // verilog_format: on
`endif

endmodule
