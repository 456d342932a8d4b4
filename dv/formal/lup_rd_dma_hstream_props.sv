module lup_rd_dma_hstream_props
  import lup_pkg::*;
#(
  parameter int unsigned SegCredits = 16,
  parameter int unsigned WalkDepth = 2,
  parameter int unsigned WalkBits = 83,
  parameter int unsigned OrderBits = 45,
  parameter bit PairedBasepoints = 1'b0,
  parameter int unsigned OrderPtrWidth = $clog2(SegCredits),
  parameter int unsigned WalkPtrWidth = $clog2(WalkDepth)
) (
  input logic                                      clk_i,
  input logic                                      rst_ni,
  input job_ctx_array_t                            job_ctx_i,
  input job_start_t                                job_start_i,
  input logic           [               Slots-1:0] kill_i,
  input logic                                      hstg_free_valid_i,
  input logic           [         HStgAddrWidth:0] hstg_free_words_i,
  input logic                                      seg_valid_o,
  input logic                                      seg_ready_i,
  input seg_t                                      seg_o,
  // walker
  input logic                                      walk_run,
  input slot_t                                     walk_slot,
  input group_t                                    walk_group,
  input set_t                                      walk_set,
  input logic           [         BpuIdxWidth-1:0] walk_unit,
  input logic           [               Slots-1:0] walk_started,
  input addr_t                                     walk_h_ptr,
  input addr_t                                     walk_h_set,
  input addr_t                                     walk_h_next,
  input logic           [         HStgAddrWidth:0] stg_credit,
  input logic           [$clog2(SegCredits+1)-1:0] seg_credit,
  input logic           [       SegBeatsWidth-1:0] cand_beats,
  // walk queue
  input logic                                      walk_valid,
  input logic           [            WalkBits-1:0] walk_seg,
  input logic           [            WalkBits-1:0] walk_mem         [ WalkDepth],
  input logic           [        WalkPtrWidth-1:0] walk_rd_ptr,
  input logic           [        WalkPtrWidth-1:0] walk_wr_ptr,
  input logic           [ $clog2(WalkDepth+1)-1:0] walk_count,
  input logic                                      walk_ready,
  // splitter
  input logic                                      split_active,
  input logic           [            WalkBits-1:0] split_seg,
  // order queue and segment output buffer
  input logic           [           OrderBits-1:0] order_mem        [SegCredits],
  input logic           [       OrderPtrWidth-1:0] order_rd_ptr,
  input logic           [       OrderPtrWidth-1:0] order_wr_ptr,
  input logic           [$clog2(SegCredits+1)-1:0] order_count,
  input logic                                      order_ready,
  input logic                                      seg_skid_valid,
  input logic                                      seg_in_ready,
  input seg_t                                      seg_skid_data
);

  localparam int unsigned BeatsWidth = SegBeatsWidth;
  localparam int unsigned BeatShift = $clog2(RdDataWidth / 8);
  localparam int unsigned SeqWidth = HStgAddrWidth + 2;
  localparam int unsigned OpenWidth = $clog2(SegCredits + 1) + 1;
  localparam int unsigned WordsWidth = HStgAddrWidth + 4;

  typedef logic [WordsWidth-1:0] words_t;

  // views of the design's queue entries
  typedef struct packed {
    slot_t                    slot;
    group_t                   group;
    set_t                     set;
    logic [SymWidth-1:0]      index;
    addr_t                    addr;
    logic [BeatsWidth-1:0]    beats;
    logic [HStgAddrWidth-1:0] base;
  } walk_view_t;

  typedef struct packed {
    slot_t                    slot;
    group_t                   group;
    set_t                     set;
    logic [SymWidth-1:0]      index;
    logic [HStgAddrWidth-1:0] base;
    logic [BeatsWidth-1:0]    beats;
    logic                     killed;
    logic [SeqWidth-1:0]      end_seq;
  } order_view_t;

  // the fields an H segment keeps from the walker to the feeder
  typedef struct packed {
    slot_t                    slot;
    group_t                   group;
    set_t                     set;
    logic [SymWidth-1:0]      index;
    logic [HStgAddrWidth-1:0] base;
    logic [BeatsWidth-1:0]    beats;
  } seg_key_t;

  if (SegCredits != 2 ** OrderPtrWidth || WalkDepth != 2 ** WalkPtrWidth) begin : g_depths
    $error("lup_rd_dma_hstream_props: queue depths must be powers of two");
  end

  if ($bits(walk_view_t) != WalkBits || $bits(order_view_t) != OrderBits) begin : g_layout
    $error("lup_rd_dma_hstream_props: queue entry layout differs from the design");
  end

  function automatic seg_key_t key_of_walk(logic [WalkBits-1:0] bits);
    walk_view_t view;
    view = walk_view_t'(bits);
    return '{view.slot, view.group, view.set, view.index, view.base, view.beats};
  endfunction

  function automatic seg_key_t key_of_order(logic [OrderBits-1:0] bits);
    order_view_t view;
    view = order_view_t'(bits);
    return '{view.slot, view.group, view.set, view.index, view.base, view.beats};
  endfunction

  function automatic seg_key_t key_of_seg(seg_t seg);
    return '{seg.slot, seg.group, seg.set, seg.index, HStgAddrWidth'(seg.base), seg.beats};
  endfunction

  function automatic words_t beats_of_walk(logic [WalkBits-1:0] bits);
    walk_view_t view;
    view = walk_view_t'(bits);
    return words_t'(view.beats);
  endfunction

  // a segment holds two beats for each column of its one or two basepoints
  function automatic logic beats_ok(logic [BeatsWidth-1:0] beats);
    return beats != '0 && beats <= BeatsWidth'(2 * Users * (PairedBasepoints ? 2 : 1));
  endfunction

  logic seg_done;
  seg_key_t walk_key;
  walk_view_t walk_view;

  assign seg_done  = seg_valid_o && seg_ready_i;
  assign walk_key  = key_of_walk(walk_seg);
  assign walk_view = walk_view_t'(walk_seg);

  // Segments walked and not yet handed on, ring words reserved and handed on, one tracked
  // segment, and the accounting of the walk queue, splitter, order queue and output buffer.
  logic settled_q;
  words_t reserved_q;
  logic held_q;
  seg_key_t key_q;
  logic [OpenWidth-1:0] ahead_q;
  logic stream_consistent;
  logic segments_consistent;
  walk_view_t split_view;
  seg_key_t walk_keys[WalkDepth];
  logic walk_ok[WalkDepth];
  seg_key_t order_keys[SegCredits];

  assign split_view = walk_view_t'(split_seg);

  for (genvar i = 0; i < WalkDepth; i++) begin : g_walk_keys
    assign walk_keys[i] = key_of_walk(walk_mem[i]);
    assign walk_ok[i]   = beats_ok(SegBeatsWidth'(beats_of_walk(walk_mem[i])));
  end

  for (genvar i = 0; i < SegCredits; i++) begin : g_order_keys
    assign order_keys[i] = key_of_order(order_mem[i]);
  end

  lup_rd_dma_order_props #(
    .key_t     (seg_key_t),
    .SegCredits(SegCredits),
    .WalkDepth (WalkDepth),
    .WordsWidth(WordsWidth),
    .FreeWidth (HStgAddrWidth + 1),
    .RingWords (HStagingWords)
  ) u_order_props (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .walk_valid_i         (walk_valid),
    .walk_key_i           (walk_key),
    .seg_done_i           (seg_done),
    .free_valid_i         (hstg_free_valid_i),
    .free_words_i         (hstg_free_words_i),
    .seg_credit_i         (seg_credit),
    .walk_mem_i           (walk_keys),
    .walk_ok_i            (walk_ok),
    .walk_rd_ptr_i        (walk_rd_ptr),
    .walk_wr_ptr_i        (walk_wr_ptr),
    .walk_count_i         (walk_count),
    .walk_ready_i         (walk_ready),
    .split_active_i       (split_active),
    .split_key_i          (key_of_walk(split_seg)),
    .split_ok_i           (beats_ok(split_view.beats)),
    .order_mem_i          (order_keys),
    .order_rd_ptr_i       (order_rd_ptr),
    .order_wr_ptr_i       (order_wr_ptr),
    .order_count_i        (order_count),
    .order_ready_i        (order_ready),
    .seg_out_valid_i      (seg_valid_o),
    .seg_skid_valid_i     (seg_skid_valid),
    .seg_in_ready_i       (seg_in_ready),
    .seg_out_key_i        (key_of_seg(seg_o)),
    .seg_skid_key_i       (key_of_seg(seg_skid_data)),
    .seg_key_i            (key_of_seg(seg_o)),
    .credit_i             (stg_credit),
    .settled_o            (settled_q),
    .seg_open_o           (),
    .reserved_o           (reserved_q),
    .unfreed_o            (),
    .held_o               (held_q),
    .key_o                (key_q),
    .ahead_o              (ahead_q),
    .inflight_words_o     (),
    .queues_consistent_o  (stream_consistent),
    .segments_consistent_o(segments_consistent),
    .tracked_consistent_o ()
  );

  // Basepoints of a group within its valid lanes, lanes 0, 5, 10 and 15 at stride 5 and lanes
  // 0 and 15 at stride 15. Paired, a segment is an H frame of up to two basepoints, named 0 or 1.
  // Otherwise a segment is one basepoint, named by the unit that serves it.
  function automatic logic [2:0] basepoints(job_ctx_t ctx, group_t group);
    lane_mask_t valid;
    valid = (group == ctx.groups - 1'b1) ? ctx.last_mask : '1;
    if (ctx.stride15) begin
      return 3'(valid[0]) + 3'(valid[15]);
    end
    return 3'(valid[0]) + 3'(valid[5]) + 3'(valid[10]) + 3'(valid[15]);
  endfunction

  function automatic logic [BpuIdxWidth-1:0] final_unit(job_ctx_t ctx, group_t group);
    logic [2:0] count;
    count = basepoints(ctx, group);
    if (PairedBasepoints) begin
      return BpuIdxWidth'(!ctx.stride15 && count > 3'd2);
    end
    if (ctx.stride15) begin
      return (count == 3'd2) ? BpuIdxWidth'(Bpus - 1) : '0;
    end
    return BpuIdxWidth'(count - 1'b1);
  endfunction

  function automatic logic unit_valid(job_ctx_t ctx, group_t group, logic [BpuIdxWidth-1:0] unit);
    if (PairedBasepoints || !ctx.stride15) begin
      return unit <= final_unit(ctx, group);
    end
    return unit == '0 || unit == final_unit(ctx, group);
  endfunction

  function automatic logic [BpuIdxWidth-1:0] next_unit(job_ctx_t ctx, logic [BpuIdxWidth-1:0] unit);
    if (!PairedBasepoints && ctx.stride15) begin
      return BpuIdxWidth'(Bpus - 1);
    end
    return unit + 1'b1;
  endfunction

  // first basepoint of a segment within its group, and its basepoint count
  function automatic logic [2:0] first_basepoint(job_ctx_t ctx, logic [BpuIdxWidth-1:0] unit);
    if (PairedBasepoints) begin
      return {unit[0], 1'b0};
    end
    if (ctx.stride15) begin
      return 3'(unit != '0);
    end
    return 3'(unit);
  endfunction

  function automatic logic [2:0] segment_basepoints(job_ctx_t ctx, group_t group,
                                                    logic [BpuIdxWidth-1:0] unit);
    logic [2:0] count;
    count = basepoints(ctx, group);
    if (!PairedBasepoints) begin
      return 3'd1;
    end
    if (unit != '0) begin
      return count - 3'd2;
    end
    return (count > 3'd2) ? 3'd2 : count;
  endfunction

  function automatic logic [BeatsWidth-1:0] segment_beats(job_ctx_t ctx, group_t group,
                                                          logic [BpuIdxWidth-1:0] unit);
    return BeatsWidth'(2) * BeatsWidth'(ctx.columns) *
        BeatsWidth'(segment_basepoints(ctx, group, unit));
  endfunction

  // walk order of each slot: the segments of a group-segment, then the next set of the group,
  // then set 0 of the next group
  logic [Slots-1:0] first_q;
  group_t [Slots-1:0] last_group_q;
  set_t [Slots-1:0] last_set_q;
  logic [Slots-1:0][BpuIdxWidth-1:0] last_unit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (job_start_i.valid && job_start_i.slot == slot_t'(s)) begin
          first_q[s] <= 1'b1;
        end else if (walk_valid && walk_view.slot == slot_t'(s)) begin
          first_q[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_valid) begin
      last_group_q[walk_view.slot] <= walk_view.group;
      last_set_q[walk_view.slot]   <= walk_view.set;
      last_unit_q[walk_view.slot]  <= BpuIdxWidth'(walk_view.index);
    end
  end

  function automatic logic follows(slot_t slot, group_t group, set_t set,
                                   logic [BpuIdxWidth-1:0] unit);
    job_ctx_t ctx;
    logic next;
    ctx = job_ctx_i[slot];
    if (first_q[slot]) begin
      next = group == '0 && set == '0 && unit == '0;
    end else if (last_unit_q[slot] != final_unit(ctx, last_group_q[slot])) begin
      next = group == last_group_q[slot] && set == last_set_q[slot] &&
          unit == next_unit(ctx, last_unit_q[slot]);
    end else if ((SetWidth + 1)'(last_set_q[slot]) + 1'b1 < ctx.sets) begin
      next = group == last_group_q[slot] && set == last_set_q[slot] + 1'b1 && unit == '0;
    end else begin
      next = group == last_group_q[slot] + 1'b1 && set == '0 && unit == '0;
    end
    return next && group < ctx.groups && (SetWidth + 1)'(set) < ctx.sets && unit_valid(
        ctx, group, unit
    );
  endfunction

  logic walk_in_order;
  logic walker_consistent;

  assign walk_in_order = walk_view.index < SymWidth'(Bpus) && follows(
      walk_view.slot, walk_view.group, walk_view.set, BpuIdxWidth'(walk_view.index)
  );

  // the walker's place agrees with the segments it walked; a started slot it
  // does not serve has walked nothing yet
  always_comb begin
    walker_consistent = 1'b1;
    if (walk_run) begin
      walker_consistent &= walk_started[walk_slot] &&
          follows(walk_slot, walk_group, walk_set, walk_unit);
    end
    for (int s = 0; s < Slots; s++) begin
      if (walk_started[s] && !(walk_run && walk_slot == slot_t'(s))) begin
        walker_consistent &= first_q[s];
      end
    end
  end

  // Set d, basepoint p and column c lie at h_base + d * set_pitch + (p * C + c) * 256, taken
  // here as a tiling: a segment follows on from the one before it in its group-segment, a
  // group's set d starts set_pitch after its set d - 1, and a group's set 0 starts where the
  // set 0 of the group before it ended. Each segment holds two staging words for each of the
  // C = U + K vectors of its basepoints.
  addr_t [Slots-1:0] end_q;
  addr_t [Slots-1:0] set_start_q;
  addr_t [Slots-1:0] group_start_q;

  always_ff @(posedge clk_i) begin
    if (walk_valid) begin
      end_q[walk_view.slot] <= walk_view.addr + (addr_t'(walk_view.beats) << BeatShift);
      if (walk_view.index == '0) begin
        set_start_q[walk_view.slot] <= walk_view.addr;
        if (walk_view.set == '0) begin
          group_start_q[walk_view.slot] <= walk_view.addr;
        end
      end
    end
  end

  // bytes of a number of basepoints of C vectors each
  function automatic addr_t basepoint_bytes(job_ctx_t ctx, logic [2:0] count);
    return addr_t'(8'(count) * 8'(ctx.columns)) << 8;
  endfunction

  // the address of the next segment of a slot, in the given group and set
  function automatic addr_t next_addr(slot_t slot, group_t group, set_t set);
    if (first_q[slot]) begin
      return job_ctx_i[slot].h_base;
    end
    if (group == last_group_q[slot] && set == last_set_q[slot]) begin
      return end_q[slot];
    end
    if (group == last_group_q[slot]) begin
      return set_start_q[slot] + job_ctx_i[slot].set_pitch;
    end
    return group_start_q[slot] + basepoint_bytes(
        job_ctx_i[slot], basepoints(job_ctx_i[slot], last_group_q[slot])
    );
  endfunction

  logic walk_size_ok;
  logic walk_addr_ok;
  logic walker_addr_ok;
  job_ctx_t walker_ctx;

  assign walker_ctx = job_ctx_i[walk_slot];
  assign walk_size_ok = walk_view.beats == segment_beats(
      job_ctx_i[walk_view.slot], walk_view.group, BpuIdxWidth'(walk_view.index)
  );
  assign walk_addr_ok = walk_view.addr == next_addr(walk_view.slot, walk_view.group, walk_view.set);

  // The walker's running addresses are those of its next segment, of that segment's group in
  // its set, and of the end of the group's set 0.
  always_comb begin
    walker_addr_ok = 1'b1;
    if (walk_run) begin
      walker_addr_ok &= walk_h_ptr == next_addr(walk_slot, walk_group, walk_set);
      if (walk_unit == '0) begin
        walker_addr_ok &= walk_h_set == walk_h_ptr;
      end else begin
        walker_addr_ok &= walk_h_set == set_start_q[walk_slot] && walk_h_ptr ==
            set_start_q[walk_slot] + basepoint_bytes(
            walker_ctx, first_basepoint(walker_ctx, walk_unit)
        );
        if (walk_set == '0) begin
          walker_addr_ok &= set_start_q[walk_slot] == group_start_q[walk_slot];
        end
      end
      if (walk_set != '0) begin
        walker_addr_ok &= walk_h_next == group_start_q[walk_slot] +
            basepoint_bytes(walker_ctx, basepoints(walker_ctx, walk_group));
      end
    end
  end

  // only H segments in the output buffer
  logic queues_consistent;

  assign queues_consistent = stream_consistent && (!seg_valid_o || seg_o.kind == SegH)
      && (!seg_skid_valid || seg_skid_data.kind == SegH);

  // the engine starts only an idle slot with a context in range and holds it while the slot
  // is walked
  lup_rd_dma_job_props #(
    .HoldCtx(1'b1),
    .WithH  (1'b1)
  ) u_job (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .settled_i  (settled_q),
    .job_ctx_i  (job_ctx_i),
    .job_start_i(job_start_i),
    .kill_i     (kill_i),
    .started_i  (walk_started),
    .last_kill_o()
  );

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (queues_consistent);
`ifdef PROVE_ORDER
      if (seg_done) begin
        assert (seg_o.kind == SegH);
      end
      assert (segments_consistent);
`endif
`ifdef PROVE_WALK
      // each slot's segments are walked in group-segment order, none left out
      if (walk_valid) begin
        assert (walk_in_order);
      end
      assert (walker_consistent);
`endif
`ifdef PROVE_LAYOUT
      // each slot's segments hold C vectors a basepoint and start at their basepoint's place
      if (walk_valid) begin
        assert (walk_size_ok);
        assert (walk_addr_ok);
      end
      assert (walker_addr_ok);
      assert (walker_consistent);
`endif
`ifdef PROVE_CREDIT
      // no reservation exceeds the free words
      if (walk_valid) begin
        assert (words_t'(cand_beats) <= words_t'(stg_credit));
      end
`endif
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (seg_done && held_q && ahead_q == '0 && key_q.group != '0);
      cover (walk_valid && walk_view.index == SymWidth'(PairedBasepoints ? 1 : Bpus - 1));
      cover (walk_valid && walk_view.set != '0 && walk_view.group != '0
             && job_ctx_i[walk_view.slot].set_pitch != '0);
      cover (hstg_free_valid_i && reserved_q == words_t'(HStagingWords));
      cover (seg_done && held_q && ahead_q == '0 && key_q.group != '0
             && job_ctx_i[key_q.slot].columns > job_ctx_i[key_q.slot].users);
    end
  end
`else
  int unsigned segments_checked = 0;
  int unsigned walked_checked = 0;

  always @(posedge clk_i) begin
    if (rst_ni && seg_done && held_q && ahead_q == '0) begin
      segments_checked <= segments_checked + 1;
    end
    if (rst_ni && walk_valid && !first_q[walk_view.slot]) begin
      walked_checked <= walked_checked + 1;
    end
  end

  final begin
    $display("H stream properties: %0d segments and %0d walk steps checked", segments_checked,
             walked_checked);
    if (segments_checked == 0 || walked_checked == 0) begin
      $error("no tracked H segment or no H walk step reached");
    end
  end

  // verilog_format: off
  hseg_kind_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    seg_done |-> seg_o.kind == SegH);

  hwalk_in_order_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_valid |-> walk_in_order);

  hwalk_size_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_valid |-> walk_size_ok);

  hwalk_addr_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_valid |-> walk_addr_ok);

  hwalker_addr_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    walker_addr_ok);

  hring_reserve_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_valid |-> words_t'(cand_beats) <= words_t'(stg_credit));

  hqueues_consistent_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    queues_consistent);

  hsegments_consistent_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    segments_consistent);

  hwalker_consistent_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    walker_consistent);
  // verilog_format: on
`endif

endmodule
