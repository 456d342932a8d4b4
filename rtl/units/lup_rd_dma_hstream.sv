module lup_rd_dma_hstream
  import lup_pkg::*;
#(
  parameter int unsigned SegCredits       = 16,
  parameter int unsigned LenWidth         = 4,
  parameter bit          PairedBasepoints = 1'b0
) (
  input  logic                               clk_i,
  input  logic                               rst_ni,
  input  job_ctx_array_t                     job_ctx_i,
  input  job_start_t                         job_start_i,
  input  logic           [        Slots-1:0] kill_i,
  input  logic                               hstg_free_valid_i,
  input  logic           [  HStgAddrWidth:0] hstg_free_words_i,
  output logic                               burst_valid_o,
  input  logic                               burst_ready_i,
  output addr_t                              burst_addr_o,
  output logic           [     LenWidth-1:0] burst_len_o,
  output slot_t                              burst_slot_o,
  output logic           [HStgAddrWidth-1:0] burst_stg_o,
  input  logic                               beat_i,
  input  logic                               err_mark_i,
  input  slot_t                              err_slot_i,
  input  logic           [        Slots-1:0] err_seen_i,
  output logic                               seg_valid_o,
  input  logic                               seg_ready_i,
  output seg_t                               seg_o,
  output logic           [        Slots-1:0] busy_o
);

  localparam int unsigned BeatsWidth = SegBeatsWidth;
  localparam int unsigned WalkDepth = 2;
  localparam int unsigned SeqWidth = HStgAddrWidth + 2;

  // every walked segment is an H segment, so the kind is left out
  typedef struct packed {
    slot_t                    slot;
    group_t                   group;
    set_t                     set;
    logic [SymWidth-1:0]      index;
    addr_t                    addr;
    logic [BeatsWidth-1:0]    beats;
    logic [HStgAddrWidth-1:0] base;
  } walk_seg_t;

  typedef struct packed {
    slot_t                    slot;
    group_t                   group;
    set_t                     set;
    logic [SymWidth-1:0]      index;
    logic [HStgAddrWidth-1:0] base;
    logic [BeatsWidth-1:0]    beats;
    logic                     killed;
    logic [SeqWidth-1:0]      end_seq;
  } order_t;

  // H walker
  logic walk_valid;
  logic walk_ready;
  walk_seg_t walk_seg;
  logic seg_done;

  lup_rd_dma_hwalk #(
    .walk_seg_t      (walk_seg_t),
    .SegCredits      (SegCredits),
    .PairedBasepoints(PairedBasepoints)
  ) u_hwalk (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .job_ctx_i        (job_ctx_i),
    .job_start_i      (job_start_i),
    .kill_i           (kill_i),
    .hstg_free_valid_i(hstg_free_valid_i),
    .hstg_free_words_i(hstg_free_words_i),
    .seg_done_i       (seg_done),
    .seg_done_slot_i  (seg_o.slot),
    .out_valid_o      (walk_valid),
    .out_ready_i      (walk_ready),
    .out_o            (walk_seg),
    .busy_o           (busy_o)
  );

  logic split_in_valid;
  logic split_in_ready;
  walk_seg_t split_in;
  logic [$clog2(WalkDepth+1)-1:0] walk_count;

  lup_fifo #(
    .Depth (WalkDepth),
    .data_t(walk_seg_t)
  ) u_walk_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (walk_valid),
    .in_ready_o (walk_ready),
    .in_data_i  (walk_seg),
    .out_valid_o(split_in_valid),
    .out_ready_i(split_in_ready),
    .out_data_o (split_in),
    .count_o    (walk_count)
  );

  // burst splitter
  walk_seg_t split_seg;
  logic order_in_valid;
  logic order_in_ready;
  order_t order_in;

  lup_rd_dma_split #(
    .walk_seg_t(walk_seg_t),
    .order_t   (order_t),
    .StgWidth  (HStgAddrWidth),
    .SeqWidth  (SeqWidth),
    .LenWidth  (LenWidth)
  ) u_split (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .kill_i         (kill_i),
    .in_valid_i     (split_in_valid),
    .in_ready_o     (split_in_ready),
    .in_i           (split_in),
    .in_tail_addr_i (addr_t'(0)),
    .in_tail_beats_i(SegBeatsWidth'(0)),
    .pass_i         (1'b0),
    .seg_o          (split_seg),
    .burst_valid_o  (burst_valid_o),
    .burst_ready_i  (burst_ready_i),
    .burst_addr_o   (burst_addr_o),
    .burst_len_o    (burst_len_o),
    .burst_slot_o   (burst_slot_o),
    .burst_stg_o    (burst_stg_o),
    .order_valid_o  (order_in_valid),
    .order_o        (order_in)
  );

  // every H segment reads its beats, so the held segment is not looked at here
  logic unused_split;
  assign unused_split = ^split_seg;

  // H beats received, and the first error position of each slot
  logic [SeqWidth-1:0] rx_seq_q;
  logic [Slots-1:0][SeqWidth-1:0] err_pos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_seq_q <= '0;
    end else if (beat_i) begin
      rx_seq_q <= rx_seq_q + SeqWidth'(1);
    end
  end

  // An error in either stream marks every H segment of the slot that is not
  // complete yet.
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < Slots; s++) begin
      if (err_mark_i && err_slot_i == slot_t'(s)) err_pos_q[s] <= rx_seq_q + SeqWidth'(1);
    end
  end

  // segments retire in stream order once their last beat is written
  logic order_out_valid;
  logic order_out_ready;
  order_t order_head;
  logic [$clog2(SegCredits+1)-1:0] order_count;
  logic [SeqWidth-1:0] order_wait;
  logic [SeqWidth-1:0] order_err_dist;
  logic order_done;
  logic out_in_ready;
  seg_t retire;

  lup_fifo #(
    .Depth (SegCredits),
    .data_t(order_t)
  ) u_order (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (order_in_valid),
    .in_ready_o (order_in_ready),
    .in_data_i  (order_in),
    .out_valid_o(order_out_valid),
    .out_ready_i(order_out_ready),
    .out_data_o (order_head),
    .count_o    (order_count)
  );

  assign order_wait = rx_seq_q - order_head.end_seq;
  assign order_err_dist = order_head.end_seq - err_pos_q[order_head.slot];
  assign order_done = order_out_valid && !order_wait[SeqWidth-1];
  assign order_out_ready = order_done && out_in_ready;

  always_comb begin
    retire = '0;
    retire.kind = SegH;
    retire.slot = order_head.slot;
    retire.group = order_head.group;
    retire.set = order_head.set;
    retire.index = order_head.index;
    retire.base = StgAddrWidth'(order_head.base);
    retire.beats = order_head.beats;
    retire.err = order_head.killed || (err_seen_i[order_head.slot] && !order_err_dist[SeqWidth-1]);
  end

  lup_skid #(
    .data_t(seg_t)
  ) u_seg_skid (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (order_done),
    .in_ready_o (out_in_ready),
    .in_data_i  (retire),
    .out_valid_o(seg_valid_o),
    .out_ready_i(seg_ready_i),
    .out_data_o (seg_o)
  );

  assign seg_done = seg_valid_o && seg_ready_i;

  // assertions
`ifndef SYNTHESIS
  queue_counts_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(walk_count) <= WalkDepth && 32'(order_count) <= SegCredits)
  else $error("H walk or order queue count out of range");

  order_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_in_valid |-> order_in_ready)
  else $error("H segment order queue overflow");

  seg_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seg_valid_o && !seg_ready_i |=> seg_valid_o && $stable(
      seg_o
  ))
  else $error("H segment changed before its handshake");

  // segments leave in ring order
  logic seg_seen_q;
  logic [HStgAddrWidth-1:0] seg_next_base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_seen_q <= 1'b0;
      seg_next_base_q <= '0;
    end else if (seg_done) begin
      seg_seen_q <= 1'b1;
      seg_next_base_q <= HStgAddrWidth'(seg_o.base) + HStgAddrWidth'(seg_o.beats);
    end
  end

  seg_ring_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seg_valid_o && seg_seen_q |-> HStgAddrWidth'(seg_o.base) == seg_next_base_q)
  else $error("H segment out of ring order");
`endif

endmodule
