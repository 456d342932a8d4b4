module lup_rd_dma_order_props #(
  parameter type         key_t         = logic,
  parameter int unsigned SegCredits    = 32,
  parameter int unsigned WalkDepth     = 2,
  parameter int unsigned WordsWidth    = 16,
  parameter int unsigned FreeWidth     = 12,
  parameter int unsigned RingWords     = 256,
  parameter int unsigned OpenWidth     = $clog2(SegCredits + 1) + 1,
  parameter int unsigned OrderPtrWidth = $clog2(SegCredits),
  parameter int unsigned WalkPtrWidth  = $clog2(WalkDepth)
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  logic                            walk_valid_i,
  input  key_t                            walk_key_i,
  input  logic                            seg_done_i,
  input  logic                            free_valid_i,
  input  logic [           FreeWidth-1:0] free_words_i,
  input  logic [$clog2(SegCredits+1)-1:0] seg_credit_i,
  // walk queue
  input  key_t                            walk_mem_i           [ WalkDepth],
  input  logic                            walk_ok_i            [ WalkDepth],
  input  logic [        WalkPtrWidth-1:0] walk_rd_ptr_i,
  input  logic [        WalkPtrWidth-1:0] walk_wr_ptr_i,
  input  logic [ $clog2(WalkDepth+1)-1:0] walk_count_i,
  input  logic                            walk_ready_i,
  // splitter
  input  logic                            split_active_i,
  input  key_t                            split_key_i,
  input  logic                            split_ok_i,
  // order queue and segment output buffer
  input  key_t                            order_mem_i          [SegCredits],
  input  logic [       OrderPtrWidth-1:0] order_rd_ptr_i,
  input  logic [       OrderPtrWidth-1:0] order_wr_ptr_i,
  input  logic [$clog2(SegCredits+1)-1:0] order_count_i,
  input  logic                            order_ready_i,
  input  logic                            seg_out_valid_i,
  input  logic                            seg_skid_valid_i,
  input  logic                            seg_in_ready_i,
  input  key_t                            seg_out_key_i,
  input  key_t                            seg_skid_key_i,
  input  key_t                            seg_key_i,
  input  logic [           FreeWidth-1:0] credit_i,
  output logic                            settled_o,
  output logic [           OpenWidth-1:0] seg_open_o,
  output logic [          WordsWidth-1:0] reserved_o,
  output logic [          WordsWidth-1:0] unfreed_o,
  output logic                            held_o,
  output key_t                            key_o,
  output logic [           OpenWidth-1:0] ahead_o,
  output logic [          WordsWidth-1:0] inflight_words_o,
  output logic                            queues_consistent_o,
  output logic                            segments_consistent_o,
  output logic                            tracked_consistent_o
);

  localparam int unsigned CountWidth = 8;

  typedef logic [WordsWidth-1:0] words_t;
  typedef logic [CountWidth-1:0] count_t;

  words_t freed;

  assign freed = free_valid_i ? words_t'(free_words_i) : '0;

  // segments walked and not yet handed on, and one tracked segment
  lup_track_props #(
    .key_t    (key_t),
    .OpenWidth(OpenWidth),
    .PickEvery(4)
  ) u_track (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .in_i    (walk_valid_i),
    .in_key_i(walk_key_i),
    .out_i   (seg_done_i),
    .pick_i  (),
    .open_o  (seg_open_o),
    .held_o  (held_o),
    .key_o   (key_o),
    .ahead_o (ahead_o)
  );

  // the proof starts in reset
  lup_reset_props u_reset (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .settled_o(settled_o)
  );

  // ring words reserved and handed on
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_o <= '0;
      unfreed_o  <= '0;
    end else begin
      reserved_o <= reserved_o + (walk_valid_i ? words_t'(walk_key_i.beats) : '0) - freed;
      unfreed_o  <= unfreed_o + (seg_done_i ? words_t'(seg_out_key_i.beats) : '0) - freed;
    end
  end

  // Accounting of the walk queue, splitter, order queue and output buffer, and the place of
  // the tracked segment, which make the properties inductive.
  count_t seg_skid_count;
  count_t seg_position;

  // ready is low in the first cycle out of reset
  function automatic logic fifo_ok(count_t count, logic ready, logic settled, count_t depth,
                                   logic pointers_ok);
    return count <= depth && pointers_ok
        && (settled ? ready == (count != depth) : !ready && count == '0);
  endfunction

  always_comb begin
    seg_skid_count = count_t'(seg_out_valid_i) + count_t'(seg_skid_valid_i);

    queues_consistent_o = fifo_ok(
      count_t'(walk_count_i),
      walk_ready_i,
      settled_o,
      count_t'(WalkDepth),
      walk_wr_ptr_i == WalkPtrWidth'(walk_rd_ptr_i + walk_count_i)
    );
    queues_consistent_o &= fifo_ok(
        count_t'(order_count_i),
        order_ready_i,
        settled_o,
        count_t'(SegCredits),
        order_wr_ptr_i == OrderPtrWidth'(order_rd_ptr_i + order_count_i)
    );
    queues_consistent_o &= !seg_skid_valid_i || seg_out_valid_i;
    if (settled_o) begin
      queues_consistent_o &= seg_in_ready_i == !seg_skid_valid_i;
    end else begin
      queues_consistent_o &= !seg_in_ready_i && !seg_out_valid_i && !split_active_i
          && seg_open_o == '0 && reserved_o == '0 && unfreed_o == '0;
    end

    inflight_words_o = split_active_i ? words_t'(split_key_i.beats) : '0;
    if (seg_out_valid_i) begin
      inflight_words_o += words_t'(seg_out_key_i.beats);
    end
    if (seg_skid_valid_i) begin
      inflight_words_o += words_t'(seg_skid_key_i.beats);
    end
    // summed by storage place, so that no entry is selected through a pointer
    for (int i = 0; i < SegCredits; i++) begin
      if (count_t'(OrderPtrWidth'(i - order_rd_ptr_i)) < count_t'(order_count_i)) begin
        inflight_words_o += words_t'(order_mem_i[i].beats);
      end
    end
    for (int i = 0; i < WalkDepth; i++) begin
      if (count_t'(WalkPtrWidth'(i - walk_rd_ptr_i)) < count_t'(walk_count_i)) begin
        inflight_words_o += words_t'(walk_mem_i[i].beats);
      end
    end

    segments_consistent_o = count_t'(seg_open_o) == count_t'(walk_count_i)
        + count_t'(split_active_i) + count_t'(order_count_i) + seg_skid_count
        && count_t'(seg_credit_i) + count_t'(seg_open_o) == count_t'(SegCredits)
        && (!split_active_i || split_ok_i);
    for (int i = 0; i < WalkDepth; i++) begin
      if (count_t'(WalkPtrWidth'(i - walk_rd_ptr_i)) < count_t'(walk_count_i)) begin
        segments_consistent_o &= walk_ok_i[i];
      end
    end

    // the tracked segment sits at its turn: output buffer, order queue, splitter, walk queue
    tracked_consistent_o = ahead_o < seg_open_o;
    seg_position = count_t'(ahead_o);
    if (seg_position < seg_skid_count) begin
      tracked_consistent_o &= (ahead_o == '0 ? seg_out_key_i : seg_skid_key_i) == key_o;
    end else begin
      seg_position -= seg_skid_count;
      if (seg_position < count_t'(order_count_i)) begin
        tracked_consistent_o &= order_mem_i[OrderPtrWidth'(order_rd_ptr_i+seg_position)] == key_o;
      end else begin
        seg_position -= count_t'(order_count_i);
        if (seg_position < count_t'(split_active_i)) begin
          tracked_consistent_o &= split_key_i == key_o;
        end else begin
          seg_position -= count_t'(split_active_i);
          tracked_consistent_o &= walk_mem_i[WalkPtrWidth'(walk_rd_ptr_i+seg_position)] == key_o;
        end
      end
    end
  end

`ifdef FORMAL
  // the feeder frees only words of segments handed to it
  always_comb begin
    if (rst_ni) begin
      if (free_valid_i) begin
        assume (words_t'(free_words_i) <= unfreed_o);
      end
`ifdef PROVE_CREDIT
      // taken from the order proof: only walked segments are handed on, with their own beats
      assume (unfreed_o <= reserved_o);
`endif
    end
  end

  always_comb begin
    if (rst_ni) begin
`ifdef PROVE_ORDER
      // segments leave in walk order, each exactly once and unchanged
      if (seg_done_i) begin
        assert (seg_open_o != '0);
      end
      if (seg_done_i && held_o && ahead_o == '0) begin
        assert (seg_key_i == key_o);
      end
      if (held_o) begin
        assert (tracked_consistent_o);
      end
`endif
`ifdef PROVE_CREDIT
      // the credit is the ring less the words reserved and not yet freed
      assert (words_t'(credit_i) + reserved_o == words_t'(RingWords));
      assert (reserved_o <= words_t'(RingWords));
`endif
    end
  end
`else
  // verilog_format: off
  seg_not_invented_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    seg_done_i |-> seg_open_o != '0);

  seg_in_order_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    seg_done_i && held_o && ahead_o == '0 |-> seg_key_i == key_o);

  credit_conserved_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    words_t'(credit_i) + reserved_o == words_t'(RingWords) && unfreed_o <= reserved_o
    && reserved_o <= words_t'(RingWords));

  words_in_flight_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    reserved_o - unfreed_o == inflight_words_o);

  tracked_consistent_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    held_o |-> tracked_consistent_o);

  // the bench must keep the assumption of the proof
  free_after_hand_on_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_valid_i |-> words_t'(free_words_i) <= unfreed_o);
  // verilog_format: on
`endif

endmodule
