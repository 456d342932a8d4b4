module lup_rd_dma_props
  import lup_pkg::*;
#(
  parameter int unsigned Outstanding = 16,
  parameter int unsigned SegCredits = 32,
  parameter int unsigned WalkDepth = 2,
  parameter int unsigned WalkBits = 81,
  parameter int unsigned OrderBits = 44,
  parameter int unsigned TrackBits = 14,
  parameter int unsigned BurstBits = 52,
  parameter int unsigned DestBits = StgAddrWidth,
  parameter int unsigned TrackPtrWidth = $clog2(Outstanding),
  parameter int unsigned OrderPtrWidth = $clog2(SegCredits),
  parameter int unsigned WalkPtrWidth = $clog2(WalkDepth)
) (
  input logic                                       clk_i,
  input logic                                       rst_ni,
  input axi_rd_req_t                                axi_rd_req_o,
  /* verilator lint_off UNUSEDSIGNAL */
  input axi_rd_rsp_t                                axi_rd_rsp_i,
  input job_ctx_array_t                             job_ctx_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic                                       desc_req_valid_i,
  input logic                                       desc_req_ready_o,
  input addr_t                                      desc_req_addr_i,
  input job_start_t                                 job_start_i,
  input logic                                       stg_free_valid_i,
  input logic           [           StgAddrWidth:0] stg_free_words_i,
  input logic                                       seg_valid_o,
  input logic                                       seg_ready_i,
  input seg_t                                       seg_o,
  input logic           [                Slots-1:0] walk_started,
  input logic           [                      1:0] walk_state,
  input logic           [           StgAddrWidth:0] stg_credit,
  input logic           [ $clog2(SegCredits+1)-1:0] seg_credit,
  // walk queue
  input logic                                       walk_valid,
  input logic           [             WalkBits-1:0] walk_seg,
  input logic           [             WalkBits-1:0] walk_mem        [  WalkDepth],
  input logic           [         WalkPtrWidth-1:0] walk_rd_ptr,
  input logic           [         WalkPtrWidth-1:0] walk_wr_ptr,
  input logic           [  $clog2(WalkDepth+1)-1:0] walk_count,
  input logic                                       walk_ready,
  // splitter
  input logic                                       split_active,
  input logic           [             WalkBits-1:0] split_seg,
  input logic           [                      5:0] split_rem,
  input logic           [         StgAddrWidth-1:0] split_stg,
  input logic           [                      5:0] split_tail,
  input logic                                       split_load,
  input logic                                       order_in_valid,
  input logic           [            OrderBits-1:0] order_in,
  // AR issue and tracker
  input logic                                       ar_push,
  input logic                                       ar_h,
  input logic           [            TrackBits-1:0] track_in,
  input logic           [            TrackBits-1:0] track_mem       [Outstanding],
  input logic           [        TrackPtrWidth-1:0] track_rd_ptr,
  input logic           [        TrackPtrWidth-1:0] track_wr_ptr,
  input logic           [$clog2(Outstanding+1)-1:0] track_count,
  input logic                                       track_ready,
  input logic           [                      3:0] beat,
  input logic                                       ar_out_valid,
  input logic                                       ar_skid_valid,
  input logic                                       ar_in_ready,
  input logic           [            BurstBits-1:0] ar_out_data,
  input logic           [            BurstBits-1:0] ar_skid_data,
  // order queue and segment output buffer
  input logic           [            OrderBits-1:0] order_mem       [ SegCredits],
  input logic           [        OrderPtrWidth-1:0] order_rd_ptr,
  input logic           [        OrderPtrWidth-1:0] order_wr_ptr,
  input logic           [ $clog2(SegCredits+1)-1:0] order_count,
  input logic                                       order_ready,
  input logic                                       seg_out_valid,
  input logic                                       seg_skid_valid,
  input logic                                       seg_in_ready,
  input seg_t                                       seg_out_data,
  input seg_t                                       seg_skid_data
);

  localparam int unsigned BeatsWidth = 6;
  localparam int unsigned LenWidth = 4;
  localparam int unsigned SeqWidth = StgAddrWidth + 2;
  localparam int unsigned QueueDepth = 2 * Outstanding;
  localparam int unsigned QueuePtrWidth = $clog2(QueueDepth);
  localparam int unsigned QueueCntWidth = QueuePtrWidth + 1;
  localparam int unsigned OpenWidth = $clog2(SegCredits + 1) + 1;
  localparam int unsigned CountWidth = 8;
  localparam int unsigned WordsWidth = StgAddrWidth + 4;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [WordsWidth-1:0] words_t;

  // views of the design's queue entries
  typedef struct packed {
    seg_kind_e               kind;
    slot_t                   slot;
    group_t                  group;
    set_t                    set;
    logic [SymWidth-1:0]     index;
    addr_t                   addr;
    logic [BeatsWidth-1:0]   beats;
    addr_t                   prior_addr;
    logic [BeatsWidth-1:0]   prior_beats;
    logic [StgAddrWidth-1:0] base;
  } walk_view_t;

  typedef struct packed {
    seg_kind_e               kind;
    slot_t                   slot;
    group_t                  group;
    set_t                    set;
    logic [SymWidth-1:0]     index;
    logic [StgAddrWidth-1:0] base;
    logic [BeatsWidth-1:0]   beats;
    logic                    killed;
    logic [SeqWidth-1:0]     end_seq;
  } order_view_t;

  typedef struct packed {
    logic                desc;
    slot_t               slot;
    logic [LenWidth-1:0] len;
    logic [DestBits-1:0] stg;
  } track_view_t;

  typedef struct packed {
    addr_t               addr;
    logic [LenWidth-1:0] len;
  } burst_view_t;

  // the fields a segment keeps from the walker to the feeder
  typedef struct packed {
    seg_kind_e               kind;
    slot_t                   slot;
    group_t                  group;
    set_t                    set;
    logic [SymWidth-1:0]     index;
    logic [StgAddrWidth-1:0] base;
    logic [BeatsWidth-1:0]   beats;
  } seg_key_t;

  if (Outstanding != 2 ** TrackPtrWidth || SegCredits != 2 ** OrderPtrWidth ||
      WalkDepth != 2 ** WalkPtrWidth) begin : g_depths
    $error("lup_rd_dma_props: queue depths must be powers of two");
  end

  localparam int unsigned WalkViewBits = $bits(walk_view_t);
  localparam int unsigned OrderViewBits = $bits(order_view_t);
  localparam int unsigned TrackViewBits = $bits(track_view_t);
  localparam int unsigned BurstViewBits = $bits(burst_view_t);

  if (WalkViewBits != WalkBits || OrderViewBits != OrderBits || TrackViewBits != TrackBits ||
      BurstViewBits != BurstBits) begin : g_layout
    $error("lup_rd_dma_props: queue entry layout differs from the design");
  end

  function automatic seg_key_t key_of_walk(logic [WalkBits-1:0] bits);
    walk_view_t view;
    view = walk_view_t'(bits);
    return '{view.kind, view.slot, view.group, view.set, view.index, view.base, view.beats};
  endfunction

  function automatic seg_key_t key_of_order(logic [OrderBits-1:0] bits);
    order_view_t view;
    view = order_view_t'(bits);
    return '{view.kind, view.slot, view.group, view.set, view.index, view.base, view.beats};
  endfunction

  function automatic logic [LenWidth-1:0] len_of_track(logic [TrackBits-1:0] bits);
    track_view_t view;
    view = track_view_t'(bits);
    return view.len;
  endfunction

  function automatic logic [LenWidth-1:0] len_of_burst(logic [BurstBits-1:0] bits);
    burst_view_t view;
    view = burst_view_t'(bits);
    return view.len;
  endfunction

  function automatic seg_key_t key_of_seg(seg_t seg);
    return '{seg.kind, seg.slot, seg.group, seg.set, seg.index, seg.base, seg.beats};
  endfunction

  logic ar_done;
  logic r_done;
  logic seg_done;
  logic y_push;
  walk_view_t split_view;
  track_view_t track_in_view;

  assign ar_done = axi_rd_req_o.ar_valid && axi_rd_rsp_i.ar_ready;
  assign r_done = axi_rd_rsp_i.r_valid && axi_rd_req_o.r_ready;
  assign seg_done = seg_valid_o && seg_ready_i;
  assign y_push = ar_push && !track_in_view.desc && !ar_h;
  assign split_view = walk_view_t'(split_seg);
  assign track_in_view = track_view_t'(track_in);

  // memory model: bursts accepted on AR and not yet ended by their last R beat
  logic [LenWidth-1:0] queue_len_q[QueueDepth];
  logic [QueuePtrWidth-1:0] queue_rd_q;
  logic [QueuePtrWidth-1:0] queue_wr_q;
  logic [QueueCntWidth-1:0] queue_count_q;
  logic [LenWidth-1:0] queue_beat_q;
  logic r_last;
  logic queue_pop;
  logic queue_push;

  assign r_last = queue_beat_q == queue_len_q[queue_rd_q];
  assign queue_pop = r_done && r_last && queue_count_q != '0;
  assign queue_push = ar_done && queue_count_q != QueueCntWidth'(QueueDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_rd_q    <= '0;
      queue_wr_q    <= '0;
      queue_count_q <= '0;
      queue_beat_q  <= '0;
    end else begin
      queue_count_q <= queue_count_q + QueueCntWidth'(queue_push) - QueueCntWidth'(queue_pop);
      if (queue_push) begin
        queue_wr_q <= queue_wr_q + 1'b1;
      end
      if (queue_pop) begin
        queue_rd_q <= queue_rd_q + 1'b1;
      end
      if (r_done) begin
        queue_beat_q <= r_last ? '0 : queue_beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (queue_push) begin
      queue_len_q[queue_wr_q] <= axi_rd_req_o.ar.len[LenWidth-1:0];
    end
  end

  // Segments walked and not yet handed on, ring words reserved and handed on, one tracked
  // segment, and the accounting of the walk queue, splitter, order queue and output buffer.
  seg_key_t walk_key;
  logic settled_q;
  logic held_q;
  seg_key_t key_q;
  logic [OpenWidth-1:0] ahead_q;
  logic stream_consistent;
  logic stream_segments_consistent;
  seg_key_t walk_keys[WalkDepth];
  logic walk_ok[WalkDepth];
  seg_key_t order_keys[SegCredits];

  function automatic logic walk_entry_ok(walk_view_t view);
    return view.kind inside {SegY, SegEoj}
        && (view.kind == SegEoj ? view.prior_beats == '0
            : view.prior_beats <= BeatsWidth'(Users) && view.beats > view.prior_beats
              && view.beats - view.prior_beats <= BeatsWidth'(32));
  endfunction

  for (genvar i = 0; i < WalkDepth; i++) begin : g_walk_keys
    assign walk_keys[i] = key_of_walk(walk_mem[i]);
    assign walk_ok[i]   = walk_entry_ok(walk_view_t'(walk_mem[i]));
  end

  for (genvar i = 0; i < SegCredits; i++) begin : g_order_keys
    assign order_keys[i] = key_of_order(order_mem[i]);
  end

  lup_rd_dma_order_props #(
    .key_t     (seg_key_t),
    .SegCredits(SegCredits),
    .WalkDepth (WalkDepth),
    .WordsWidth(WordsWidth),
    .FreeWidth (StgAddrWidth + 1),
    .RingWords (StagingWords)
  ) u_order_props (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .walk_valid_i         (walk_valid),
    .walk_key_i           (walk_key),
    .seg_done_i           (seg_done),
    .free_valid_i         (stg_free_valid_i),
    .free_words_i         (stg_free_words_i),
    .seg_credit_i         (seg_credit),
    .walk_mem_i           (walk_keys),
    .walk_ok_i            (walk_ok),
    .walk_rd_ptr_i        (walk_rd_ptr),
    .walk_wr_ptr_i        (walk_wr_ptr),
    .walk_count_i         (walk_count),
    .walk_ready_i         (walk_ready),
    .split_active_i       (split_active),
    .split_key_i          (key_of_walk(split_seg)),
    .split_ok_i           (walk_entry_ok(split_view)),
    .order_mem_i          (order_keys),
    .order_rd_ptr_i       (order_rd_ptr),
    .order_wr_ptr_i       (order_wr_ptr),
    .order_count_i        (order_count),
    .order_ready_i        (order_ready),
    .seg_out_valid_i      (seg_out_valid),
    .seg_skid_valid_i     (seg_skid_valid),
    .seg_in_ready_i       (seg_in_ready),
    .seg_out_key_i        (key_of_seg(seg_out_data)),
    .seg_skid_key_i       (key_of_seg(seg_skid_data)),
    .seg_key_i            (key_of_seg(seg_o)),
    .credit_i             (stg_credit),
    .settled_o            (settled_q),
    .seg_open_o           (),
    .reserved_o           (),
    .unfreed_o            (),
    .held_o               (held_q),
    .key_o                (key_q),
    .ahead_o              (ahead_q),
    .inflight_words_o     (),
    .queues_consistent_o  (stream_consistent),
    .segments_consistent_o(stream_segments_consistent),
    .tracked_consistent_o ()
  );

  assign walk_key = key_of_walk(walk_seg);

  // words requested so far for the segment in the splitter; its bursts must tile its
  // reservation in order, and a segment closed without a kill must have requested all of it
  words_t requested_q;
  words_t burst_words;
  logic burst_in_place;
  logic close_complete;
  order_view_t closing;

  assign burst_words = words_t'(track_in_view.len) + 1'b1;
  assign burst_in_place = track_in_view.stg == StgAddrWidth'(split_view.base + requested_q)
      && requested_q + burst_words <= words_t'(split_view.beats);
  assign closing = order_view_t'(order_in);
  assign close_complete = closing.killed || closing.kind == SegEoj
      || requested_q + (y_push ? burst_words : '0)
         == words_t'(closing.beats);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      requested_q <= '0;
    end else if (split_load) begin
      requested_q <= '0;
    end else if (y_push) begin
      requested_q <= requested_q + burst_words;
    end
  end

  // Accounting of the tracker, the memory model and the AR buffer, which with that of the
  // segment stream makes the properties inductive.
  count_t ar_skid_count;
  logic   queues_consistent;
  logic   segments_consistent;
  logic   bursts_consistent;
  logic   splitter_consistent;

  always_comb begin
    ar_skid_count = count_t'(ar_out_valid) + count_t'(ar_skid_valid);

    // the tracker's ready is low in the first cycle out of reset
    queues_consistent = stream_consistent && count_t'(track_count) <= count_t'(Outstanding)
        && track_wr_ptr == TrackPtrWidth'(track_rd_ptr + track_count)
        && (settled_q ? track_ready == (count_t'(track_count) != count_t'(Outstanding))
                      : !track_ready && count_t'(track_count) == '0);
    queues_consistent &= count_t'(queue_count_q) <= count_t'(QueueDepth)
        && queue_wr_q == QueuePtrWidth'(queue_rd_q + queue_count_q);
    queues_consistent &= !ar_skid_valid || ar_out_valid;
    if (settled_q) begin
      queues_consistent &= ar_in_ready == !ar_skid_valid;
    end else begin
      queues_consistent &= !ar_in_ready && !ar_out_valid;
    end

    // the walker has only its idle, data and end states (0, 1 and 2)
    segments_consistent = walk_state inside {2'd0, 2'd1, 2'd2} && stream_segments_consistent;

    splitter_consistent = !split_active || split_view.kind == SegEoj
        || (split_rem != '0 && requested_q < words_t'(split_view.beats)
            && (split_tail == '0 || split_tail == split_view.prior_beats)
            && requested_q + words_t'(split_rem) + words_t'(split_tail)
               == words_t'(split_view.beats)
            && split_stg == StgAddrWidth'(split_view.base + requested_q));

    // bursts on the tracker are the ones in the AR buffer behind those the memory holds
    bursts_consistent = count_t'(queue_count_q) + ar_skid_count == count_t'(track_count)
        && queue_beat_q == beat;
    for (int i = 0; i < Outstanding; i++) begin
      if (count_t'(i) < count_t'(queue_count_q)) begin
        bursts_consistent &= queue_len_q[QueuePtrWidth'(queue_rd_q+i)] ==
            len_of_track(track_mem[TrackPtrWidth'(track_rd_ptr+i)]);
      end
    end
    if (ar_out_valid) begin
      bursts_consistent &= len_of_burst(ar_out_data) ==
          len_of_track(track_mem[TrackPtrWidth'(track_rd_ptr+queue_count_q)]);
    end
    if (ar_skid_valid) begin
      bursts_consistent &= len_of_burst(ar_skid_data) ==
          len_of_track(track_mem[TrackPtrWidth'(track_rd_ptr+queue_count_q+1'b1)]);
    end
  end

  // the engine starts only an idle slot with a context in range
  lup_rd_dma_job_props #(
    .HoldCtx(1'b0),
    .WithH  (1'b0)
  ) u_job (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .settled_i  (settled_q),
    .job_ctx_i  (job_ctx_i),
    .job_start_i(job_start_i),
    .kill_i     ('0),
    .started_i  (walk_started),
    .last_kill_o()
  );

  // descriptor requests are held until taken
  lup_stream_props #(
    .data_t(addr_t)
  ) u_desc_stream (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(desc_req_valid_i),
    .ready_i(desc_req_ready_o),
    .data_i (desc_req_addr_i)
  );

`ifdef FORMAL
  // the memory answers in order with correct last flags
  always_comb begin
    if (rst_ni) begin
      if (axi_rd_rsp_i.r_valid) begin
        assume (queue_count_q != '0);
        assume (axi_rd_rsp_i.r.last == r_last && axi_rd_rsp_i.r.id == '0);
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (queues_consistent);
`ifdef PROVE_LIMIT
      // one ARID, and at most Outstanding bursts on it
      if (axi_rd_req_o.ar_valid) begin
        assert (axi_rd_req_o.ar.id == '0);
      end
      assert (count_t'(queue_count_q) <= count_t'(Outstanding));
      assert (bursts_consistent);

      // an accepted descriptor request issues its AR in the same cycle
      if (desc_req_valid_i && desc_req_ready_o) begin
        assert (ar_push && track_in_view.desc);
      end

      // R is never refused
      if (settled_q) begin
        assert (axi_rd_req_o.r_ready);
      end
`endif
`ifdef PROVE_ORDER
      assert (segments_consistent);
`endif
`ifdef PROVE_STAGING
      // the ARs of a segment fill its reservation in order, each word once
      if (y_push) begin
        assert (split_active && burst_in_place);
      end
      if (order_in_valid) begin
        assert (close_complete);
      end
      assert (segments_consistent);
      assert (splitter_consistent);
`endif
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (seg_done && held_q && ahead_q == '0 && key_q.kind == SegY);
      cover (queue_count_q == QueueCntWidth'(2) && ar_skid_valid);
      cover (y_push && requested_q != '0);
    end
  end

`else
  int unsigned segments_checked = 0;
  int unsigned bursts_checked = 0;

  // counted across resets, for the report at the end
  always @(posedge clk_i) begin
    if (rst_ni && seg_done && held_q && ahead_q == '0) begin
      segments_checked <= segments_checked + 1;
    end
    if (rst_ni && y_push) begin
      bursts_checked <= bursts_checked + 1;
    end
  end

  final begin
    $display("read DMA properties: %0d segments and %0d bursts checked", segments_checked,
             bursts_checked);
    if (segments_checked == 0 || bursts_checked == 0) begin
      $error("no tracked segment or no burst reached");
    end
  end

  // verilog_format: off
  ar_one_id_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_rd_req_o.ar_valid |-> axi_rd_req_o.ar.id == '0);

  ar_limit_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_t'(queue_count_q) <= count_t'(Outstanding));

  desc_issued_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_req_valid_i && desc_req_ready_o |-> ar_push && track_in_view.desc);

  r_never_refused_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    settled_q |-> axi_rd_req_o.r_ready);

  burst_in_place_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    y_push |-> split_active && burst_in_place);

  close_complete_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    order_in_valid |-> close_complete);

  queues_consistent_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    queues_consistent);

  bursts_consistent_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    bursts_consistent);

  segments_consistent_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    segments_consistent);

  splitter_consistent_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    splitter_consistent);

  // the bench must keep the assumptions of the proof
  r_expected_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_rd_rsp_i.r_valid |-> queue_count_q != '0 && axi_rd_rsp_i.r.last == r_last &&
    axi_rd_rsp_i.r.id == '0);
  // verilog_format: on
`endif

endmodule
