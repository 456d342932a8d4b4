module lup_lane_feeder_hring_props
  import lup_pkg::*;
#(
  parameter int unsigned QueueDepth = 4,
  parameter int unsigned BeatsWidth = 6,
  parameter int unsigned SegWords = SegWords,
  parameter int unsigned QueuePtrWidth = $clog2(QueueDepth)
) (
  input logic                            clk_i,
  input logic                            rst_ni,
  input logic                            seg_valid_i,
  input logic                            seg_ready_o,
  input seg_t                            seg_i,
  input logic                            load_done_i,
  input logic                            load_done_word_i,
  input logic                            free_valid_o,
  input logic [         HStgAddrWidth:0] free_words_o,
  input logic                            nxt_valid,
  input logic                            nxt_loading,
  input logic [       HStgAddrWidth-1:0] nxt_base,
  input logic [          BeatsWidth-1:0] nxt_beats,
  input logic                            cur_loading,
  input logic [       HStgAddrWidth-1:0] cur_base,
  input logic [          BeatsWidth-1:0] cur_beats,
  input seg_t                            queue_mem       [QueueDepth],
  input logic [       QueuePtrWidth-1:0] queue_rd_ptr,
  input logic [       QueuePtrWidth-1:0] queue_wr_ptr,
  input logic [$clog2(QueueDepth+1)-1:0] queue_count
);

  localparam int unsigned WordsWidth = HStgAddrWidth + 2;
  localparam int unsigned OpenWidth = $clog2(QueueDepth + 4) + 1;

  typedef logic [WordsWidth-1:0] words_t;
  typedef logic [HStgAddrWidth-1:0] ring_t;

  typedef struct packed {
    ring_t                 base;
    logic [BeatsWidth-1:0] beats;
  } seg_key_t;

  if (QueueDepth != 2 ** QueuePtrWidth) begin : g_depth
    $error("lup_lane_feeder_hring_props: the queue depth must be a power of two");
  end

  logic push;
  seg_key_t push_key;

  assign push = seg_valid_i && seg_ready_o;
  assign push_key = '{ring_t'(seg_i.base), seg_i.beats};

  // Segments taken and not yet freed, their words, and the ring places where the next segment
  // starts and where the next free must start.
  logic   settled_q;
  words_t held_q;
  ring_t  push_ptr_q;
  ring_t  free_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q     <= '0;
      push_ptr_q <= '0;
      free_ptr_q <= '0;
    end else begin
      held_q <= held_q + (push ? words_t'(seg_i.beats) : '0)
          - (free_valid_o ? words_t'(free_words_o) : '0);
      if (push) begin
        push_ptr_q <= ring_t'(seg_i.base) + ring_t'(seg_i.beats);
      end
      if (free_valid_o) begin
        free_ptr_q <= free_ptr_q + ring_t'(free_words_o);
      end
    end
  end

  // one tracked segment, from its push to the free of its words
  logic [OpenWidth-1:0] open_q;
  logic tracked_q;
  seg_key_t key_q;
  logic [OpenWidth-1:0] ahead_q;

  lup_track_props #(
    .key_t    (seg_key_t),
    .OpenWidth(OpenWidth),
    .PickEvery(4)
  ) u_track (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .in_i    (push),
    .in_key_i(push_key),
    .out_i   (free_valid_o),
    .pick_i  (),
    .open_o  (open_q),
    .held_o  (tracked_q),
    .key_o   (key_q),
    .ahead_o (ahead_q)
  );

  // Segments not yet freed, oldest first: the free in flight, the frame whose second word
  // still loads, the next frame and the queue. Each starts where the one before it ends, and
  // the tracked segment sits at its turn.
  logic ring_consistent;
  logic tracked_consistent;
  ring_t expect_base;
  words_t words_in_design;
  logic [OpenWidth-1:0] position;

  function automatic seg_key_t key_of(seg_t seg);
    return '{ring_t'(seg.base), seg.beats};
  endfunction

  always_comb begin
    ring_consistent = queue_count <= ($clog2(QueueDepth + 1))'(QueueDepth) &&
        queue_wr_ptr == QueuePtrWidth'(queue_rd_ptr + queue_count) && (!nxt_loading || nxt_valid);
    ring_consistent &= open_q == OpenWidth'(free_valid_o) + OpenWidth'(cur_loading)
        + OpenWidth'(nxt_valid) + OpenWidth'(queue_count);
    if (!settled_q) begin
      ring_consistent &= queue_count == '0 && open_q == '0 && !nxt_valid && !cur_loading;
    end

    expect_base = free_ptr_q;
    words_in_design = '0;
    if (free_valid_o) begin
      ring_consistent &= free_words_o != '0 && free_words_o <= (HStgAddrWidth + 1)'(SegWords);
      expect_base += ring_t'(free_words_o);
      words_in_design += words_t'(free_words_o);
    end
    if (cur_loading) begin
      ring_consistent &= cur_base == expect_base && cur_beats != '0
          && cur_beats <= BeatsWidth'(SegWords);
      expect_base += ring_t'(cur_beats);
      words_in_design += words_t'(cur_beats);
    end
    if (nxt_valid) begin
      ring_consistent &= nxt_base == expect_base && nxt_beats != '0
          && nxt_beats <= BeatsWidth'(SegWords);
      expect_base += ring_t'(nxt_beats);
      words_in_design += words_t'(nxt_beats);
    end
    for (int j = 0; j < QueueDepth; j++) begin
      if (j < int'(queue_count)) begin
        ring_consistent &= key_of(
            queue_mem[QueuePtrWidth'(queue_rd_ptr+j)]
        ).base == expect_base && queue_mem[QueuePtrWidth'(queue_rd_ptr+j)].beats != '0 &&
            queue_mem[QueuePtrWidth'(queue_rd_ptr+j)].beats <= BeatsWidth'(SegWords);
        expect_base += ring_t'(queue_mem[QueuePtrWidth'(queue_rd_ptr+j)].beats);
        words_in_design += words_t'(queue_mem[QueuePtrWidth'(queue_rd_ptr+j)].beats);
      end
    end
    ring_consistent &= expect_base == push_ptr_q && words_in_design == held_q;

    tracked_consistent = ahead_q < open_q;
    position = ahead_q;
    if (free_valid_o && position == '0) begin
      tracked_consistent &= key_q == seg_key_t'{free_ptr_q, BeatsWidth'(free_words_o)};
    end else begin
      position -= OpenWidth'(free_valid_o);
      if (cur_loading && position == '0) begin
        tracked_consistent &= key_q == seg_key_t'{cur_base, cur_beats};
      end else begin
        position -= OpenWidth'(cur_loading);
        if (nxt_valid && position == '0) begin
          tracked_consistent &= key_q == seg_key_t'{nxt_base, nxt_beats};
        end else begin
          position -= OpenWidth'(nxt_valid);
          tracked_consistent &= key_of(queue_mem[QueuePtrWidth'(queue_rd_ptr+position)]) == key_q;
        end
      end
    end
  end

  lup_reset_props u_reset (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .settled_o(settled_q)
  );

`ifdef FORMAL
  // The read DMA hands on H segments of one frame of at most SegWords words each, in ring order
  // and within the ring, and the loader reports a word only for the load that waits for it.
  always_comb begin
    if (rst_ni) begin
      if (push) begin
        assume (seg_i.beats != '0 && seg_i.beats <= BeatsWidth'(SegWords));
        assume (ring_t'(seg_i.base) == push_ptr_q);
        assume (held_q + words_t'(seg_i.beats) <= words_t'(HStagingWords));
      end
      if (load_done_i) begin
        assume (load_done_word_i ? cur_loading : nxt_loading);
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      // every free returns the words of the oldest segment not yet freed, at its ring place
      if (free_valid_o) begin
        assert (open_q != '0 && words_t'(free_words_o) <= held_q);
      end
      if (free_valid_o && tracked_q && ahead_q == '0) begin
        assert (free_ptr_q == key_q.base && BeatsWidth'(free_words_o) == key_q.beats
                && free_words_o <= (HStgAddrWidth + 1)'(SegWords));
      end
      assert (held_q <= words_t'(HStagingWords));
      assert (ring_consistent);
      if (tracked_q) begin
        assert (tracked_consistent);
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (free_valid_o && tracked_q && ahead_q == '0 && key_q.base != '0);
    end
  end
`else
  int unsigned frees_checked = 0;

  always @(posedge clk_i) begin
    if (rst_ni && free_valid_o && tracked_q && ahead_q == '0) begin
      frees_checked <= frees_checked + 1;
    end
  end

  final begin
    $display("H ring properties: %0d tracked frees checked", frees_checked);
    if (frees_checked == 0) begin
      $error("no tracked H segment was freed");
    end
  end

  // verilog_format: off
  hring_free_held_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_valid_o |-> open_q != '0 && words_t'(free_words_o) <= held_q);

  hring_free_in_order_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_valid_o && tracked_q && ahead_q == '0 |-> free_ptr_q == key_q.base
    && BeatsWidth'(free_words_o) == key_q.beats);

  hring_within_ring_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    held_q <= words_t'(HStagingWords));

  hring_consistent_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ring_consistent);

  hring_tracked_consistent_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tracked_q |-> tracked_consistent);

  // the bench must keep the assumptions of the proof
  hring_push_in_order_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    push |-> seg_i.beats != '0 && seg_i.beats <= BeatsWidth'(SegWords)
    && ring_t'(seg_i.base) == push_ptr_q
    && held_q + words_t'(seg_i.beats) <= words_t'(HStagingWords));
  // verilog_format: on
`endif

endmodule
