module lup_lane_feeder_hseq
  import lup_pkg::*;
#(
  parameter int unsigned SegQueueDepth = 4,
  parameter bit          LanePath      = 1'b0
) (
  input  logic                               clk_i,
  input  logic                               rst_ni,
  input  job_ctx_array_t                     job_ctx_i,
  input  job_start_t                         job_start_i,
  input  logic           [        Slots-1:0] kill_i,
  input  logic                               seg_valid_i,
  output logic                               seg_ready_o,
  input  seg_t                               seg_i,
  input  logic           [         Bpus-1:0] bpu_done_i,
  input  logic                               hold_i,
  output logic                               want_o,
  output logic                               frame_busy_o,
  output logic                               load_start_o,
  output logic                               load_word_o,
  output logic           [HStgAddrWidth-1:0] load_base_o,
  output logic           [ UserCntWidth-1:0] load_columns_o,
  output lane_mask_t                         load_mask_o,
  input  logic                               load_busy_i,
  input  logic                               load_done_i,
  input  logic                               load_done_word_i,
  output logic                               beat_valid_o,
  output logic                               beat_sof_o,
  output logic                               beat_eof_o,
  output logic           [  AntIdxWidth-1:0] beat_index_o,
  output frame_tag_t                         beat_tag_o,
  output logic                               issue_o,
  output slot_t                              issue_slot_o,
  output group_t                             issue_group_o,
  output logic                               pair_valid_o,
  output slot_t                              pair_slot_o,
  output logic                               pair_o,
  input  logic           [        Slots-1:0] pair_ready_i,
  output logic                               free_valid_o,
  output logic           [  HStgAddrWidth:0] free_words_o,
  output logic           [        Slots-1:0] busy_o,
  output logic                               act_o
);

  localparam int unsigned BeatsWidth = $bits(seg_i.beats);
  localparam int unsigned QueueCntWidth = $clog2(SegQueueDepth + 1);
  localparam int unsigned BasepointStride = 5;
  localparam int unsigned HalfLanes = Lanes / 2;
  localparam logic [AntIdxWidth-1:0] LastIndex = AntIdxWidth'(Antennas - 1);
  localparam logic [AntIdxWidth-1:0] HalfIndex = AntIdxWidth'(Antennas / 2);
  localparam logic [BpuIdxWidth-1:0] LastUnit = BpuIdxWidth'(Bpus - 1);

  typedef struct packed {
    slot_t  slot;
    group_t group;
    set_t   set;
  } key_t;

  // one H frame: one basepoint on the matrix port, up to two on the lane path
  typedef struct packed {
    logic                     err;
    key_t                     key;
    logic [SymWidth-1:0]      index;
    logic [UserCntWidth-1:0]  columns;
    logic                     stride15;
    logic                     beamspace;
    logic [BpuIdxWidth-1:0]   bpu_lo;
    logic                     bpu_lo_valid;
    logic [BpuIdxWidth-1:0]   bpu_hi;
    logic                     bpu_hi_valid;
    logic [Bpus-1:0]          targets;
    logic [Bpus-1:0]          pair_targets;
    lane_mask_t               mask;
    logic [HStgAddrWidth-1:0] base;
    logic [BeatsWidth-1:0]    beats;
  } item_t;

  typedef struct packed {
    group_t                  last_group;
    lane_mask_t              last_mask;
    logic [UserCntWidth-1:0] columns;
    logic                    stride15;
    logic                    beamspace;
  } ctx_view_t;

  // segment queue
  logic                                             head_valid;
  logic                                             pop;
  seg_t                                             head;
  ctx_view_t                                        head_ctx;
  ctx_view_t [        Slots-1:0]                    ctx_q;
  item_t                                            head_item;
  logic                                             unused_head;
  logic                                             push;
  logic      [QueueCntWidth-1:0]                    queue_count;
  logic      [        Slots-1:0][QueueCntWidth-1:0] queued;

  // unit pair alternation of stride-15 group-segments
  logic                                             last_pair_q;
  logic                                             last_key_valid_q;
  key_t                                             last_key_q;
  logic                                             new_segment;
  logic                                             nxt_pair;
  logic      [         Bpus-1:0]                    nxt_targets;

  // next frame, word 0 loaded ahead of issue
  logic                                             nxt_valid_q;
  item_t                                            nxt_q;
  logic                                             nxt_loading_q;
  logic                                             nxt_loaded_q;

  // frame on its port, word 1 loaded during its first half
  logic                                             cur_valid_q;
  logic      [  AntIdxWidth-1:0]                    cur_count_q;
  item_t                                            cur_q;
  logic                                             cur_pair_q;
  logic                                             cur_loading_q;

  logic      [         Bpus-1:0]                    unit_busy_q;

  logic                                             drop_pending;
  logic                                             port_free;
  logic                                             region0_free;
  logic                                             units_idle;
  logic                                             pair_room;
  logic                                             drop;
  logic                                             issue;
  logic                                             start_word0;
  logic                                             done_word0;
  logic                                             done_word1;
  logic      [   BeatsWidth-1:0]                    free_cur;
  logic      [   BeatsWidth-1:0]                    free_nxt;

  assign push = seg_valid_i && seg_ready_o;

  lup_fifo #(
    .Depth    (SegQueueDepth),
    .data_t   (seg_t),
    .WriteFree(1'b1)
  ) u_seg_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (seg_valid_i),
    .in_ready_o (seg_ready_o),
    .in_data_i  (seg_i),
    .out_valid_o(head_valid),
    .out_ready_i(pop),
    .out_data_o (head),
    .count_o    (queue_count)
  );

  // context view of each slot, registered like the Y sequencer's
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        ctx_q[s].last_group <= job_ctx_i[s].groups - 1'b1;
        ctx_q[s].last_mask  <= job_ctx_i[s].last_mask;
        ctx_q[s].columns    <= job_ctx_i[s].columns;
        ctx_q[s].stride15   <= job_ctx_i[s].stride15;
        ctx_q[s].beamspace  <= job_ctx_i[s].beamspace;
      end
    end
  end

  assign head_ctx = ctx_q[head.slot];

  // Unit of a basepoint. The frame names a stride-15 basepoint by its unit in pair 0, 0 or
  // LastUnit, until its pair is known at issue.
  function automatic logic [BpuIdxWidth-1:0] unit_of(logic stride15, logic pair,
                                                     logic [BpuIdxWidth-1:0] basepoint);
    return stride15 ? pair_unit(pair, basepoint != '0) : basepoint;
  endfunction

  // decode against the job context
  always_comb begin
    lane_mask_t                   group_mask;
    logic       [       Bpus-1:0] served;
    logic       [  HalfLanes-1:0] column_mask;
    logic       [BpuIdxWidth-1:0] lo;
    logic       [BpuIdxWidth-1:0] hi;

    group_mask = (head.group == head_ctx.last_group) ? head_ctx.last_mask : '1;
    for (int k = 0; k < Bpus; k++) begin
      served[k] = group_mask[BasepointStride*k];
    end
    for (int c = 0; c < HalfLanes; c++) begin
      column_mask[c] = UserCntWidth'(c) < head_ctx.columns;
    end

    // basepoints of the frame
    if (LanePath) begin
      lo = head_ctx.stride15 ? '0 : {head.index[0], 1'b0};
      hi = head_ctx.stride15 ? LastUnit : {head.index[0], 1'b1};
    end else begin
      lo = head.index[BpuIdxWidth-1:0];
      hi = lo;
    end

    head_item              = '0;
    head_item.err          = head.err;
    head_item.key          = '{head.slot, head.group, head.set};
    head_item.index        = head.index;
    head_item.columns      = head_ctx.columns;
    head_item.stride15     = head_ctx.stride15;
    head_item.beamspace    = head_ctx.beamspace;
    head_item.bpu_lo       = lo;
    head_item.bpu_lo_valid = served[lo];
    head_item.base         = head.base[HStgAddrWidth-1:0];
    head_item.beats        = head.beats;

    if (LanePath) begin
      head_item.bpu_hi = hi;
      head_item.bpu_hi_valid = served[hi];
      head_item.mask = {served[hi] ? column_mask : '0, served[lo] ? column_mask : '0};
      head_item.targets = (Bpus'(served[lo]) << lo) | (Bpus'(served[hi]) << hi);
      head_item.pair_targets = (Bpus'(served[lo]) << unit_of(1'b1, 1'b1, lo)) |
          (Bpus'(served[hi]) << unit_of(1'b1, 1'b1, hi));
    end else begin
      head_item.bpu_lo_valid = 1'b1;
      head_item.targets      = Bpus'(1) << lo;
      head_item.pair_targets = Bpus'(1) << unit_of(1'b1, 1'b1, lo);
      for (int l = 0; l < Lanes; l++) begin
        head_item.mask[l] = UserCntWidth'(l) < head_ctx.columns;
      end
    end
  end

  assign unused_head = ^{
    head.kind, head.index[SymWidth-1:BpuIdxWidth], head.base[StgAddrWidth-1:HStgAddrWidth]
  };

  // The pair of a stride-15 frame is named at issue: the last pair used for its group-segment's
  // first frame, and the other pair for the first frame of a new group-segment.
  assign new_segment = !last_key_valid_q || last_key_q != nxt_q.key;
  assign nxt_pair = nxt_q.stride15 && (new_segment ? !last_pair_q : last_pair_q);
  assign nxt_targets = nxt_pair ? nxt_q.pair_targets : nxt_q.targets;

  // issue conditions
  assign drop_pending = nxt_valid_q && (nxt_q.err || kill_i[nxt_q.key.slot]);
  assign port_free = !cur_valid_q || (cur_count_q == LastIndex);
  assign region0_free = !cur_valid_q || (cur_count_q >= HalfIndex);
  assign units_idle = (nxt_targets & unit_busy_q) == '0;
  assign pair_room = !(nxt_q.stride15 && new_segment) || pair_ready_i[nxt_q.key.slot];

  // Drops wait for the frame ahead to finish its reads so that words are freed in ring order.
  assign drop = drop_pending && !nxt_loading_q && !cur_loading_q;

  assign want_o = nxt_valid_q && !drop_pending && nxt_loaded_q && port_free && units_idle &&
                  !cur_loading_q && !load_busy_i && pair_room;
  assign issue = want_o && !hold_i;

  assign start_word0 = nxt_valid_q && !drop_pending && !nxt_loaded_q && !nxt_loading_q &&
                       !cur_loading_q && !load_busy_i && region0_free;

  assign pop = head_valid && (!nxt_valid_q || drop || issue);

  assign done_word0 = load_done_i && !load_done_word_i;
  assign done_word1 = load_done_i && load_done_word_i;

  // word 0 ahead of issue, word 1 from the issue cycle on
  assign load_start_o = start_word0 || issue;
  assign load_word_o = issue;
  assign load_base_o = nxt_q.base;
  assign load_columns_o = nxt_q.columns;
  assign load_mask_o = nxt_q.mask;

  // next frame
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nxt_valid_q   <= 1'b0;
      nxt_q         <= '0;
      nxt_loading_q <= 1'b0;
      nxt_loaded_q  <= 1'b0;
    end else if (pop) begin
      nxt_valid_q   <= 1'b1;
      nxt_q         <= head_item;
      nxt_loading_q <= 1'b0;
      nxt_loaded_q  <= 1'b0;
    end else if (drop || issue) begin
      nxt_valid_q   <= 1'b0;
      nxt_loading_q <= 1'b0;
      nxt_loaded_q  <= 1'b0;
    end else if (start_word0) begin
      nxt_loading_q <= 1'b1;
    end else if (done_word0) begin
      nxt_loading_q <= 1'b0;
      nxt_loaded_q  <= 1'b1;
    end
  end

  // Pair 1 is taken as the last one used out of reset, so the first stride-15 group-segment
  // takes pair 0. Dropped frames leave the alternation as it was.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_pair_q      <= 1'b1;
      last_key_valid_q <= 1'b0;
      last_key_q       <= '0;
    end else if (issue && nxt_q.stride15) begin
      last_pair_q      <= nxt_pair;
      last_key_valid_q <= 1'b1;
      last_key_q       <= nxt_q.key;
    end else if (job_start_i.valid && job_start_i.slot == last_key_q.slot) begin
      last_key_valid_q <= 1'b0;
    end
  end

  // read-out
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q   <= 1'b0;
      cur_count_q   <= '0;
      cur_q         <= '0;
      cur_pair_q    <= 1'b0;
      cur_loading_q <= 1'b0;
    end else if (issue) begin
      cur_valid_q   <= 1'b1;
      cur_count_q   <= '0;
      cur_q         <= nxt_q;
      cur_pair_q    <= nxt_pair;
      cur_loading_q <= 1'b1;
    end else begin
      if (cur_valid_q) begin
        cur_count_q <= cur_count_q + 1'b1;
        if (cur_count_q == LastIndex) begin
          cur_valid_q <= 1'b0;
        end
      end
      if (done_word1) begin
        cur_loading_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_o <= 1'b0;
    end else begin
      act_o <= issue;
    end
  end

  // frame tag
  always_comb begin
    beat_tag_o              = '0;
    beat_tag_o.kind         = FrameH;
    beat_tag_o.slot         = cur_q.key.slot;
    beat_tag_o.group        = cur_q.key.group;
    beat_tag_o.set          = cur_q.key.set;
    beat_tag_o.index        = LanePath ? cur_q.index : '0;
    beat_tag_o.lane_mask    = cur_q.mask;
    beat_tag_o.stride15     = cur_q.stride15;
    beat_tag_o.beamspace    = cur_q.beamspace;
    beat_tag_o.bpu_lo       = unit_of(cur_q.stride15, cur_pair_q, cur_q.bpu_lo);
    beat_tag_o.bpu_lo_valid = cur_q.bpu_lo_valid;
    beat_tag_o.bpu_hi       = unit_of(cur_q.stride15, cur_pair_q, cur_q.bpu_hi);
    beat_tag_o.bpu_hi_valid = cur_q.bpu_hi_valid;
    beat_tag_o.pair         = cur_pair_q;
  end

  assign beat_valid_o  = cur_valid_q;
  assign beat_sof_o    = cur_valid_q && (cur_count_q == '0);
  assign beat_eof_o    = cur_valid_q && (cur_count_q == LastIndex);
  assign beat_index_o  = cur_count_q;
  assign frame_busy_o  = cur_valid_q && (cur_count_q != LastIndex);

  assign issue_o       = issue;
  assign issue_slot_o  = nxt_q.key.slot;
  assign issue_group_o = nxt_q.key.group;

  // pair of a stride-15 group-segment, given with its first H frame for its Y frames
  assign pair_valid_o  = issue && nxt_q.stride15 && new_segment;
  assign pair_slot_o   = nxt_q.key.slot;
  assign pair_o        = nxt_pair;

  // basepoint units marked busy from H issue to done
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_busy_q <= '0;
    end else begin
      unit_busy_q <= (unit_busy_q & ~bpu_done_i) | (issue ? nxt_targets : '0);
    end
  end

  // ring words back to the read DMA
  assign free_cur = done_word1 ? cur_q.beats : '0;
  assign free_nxt = drop ? nxt_q.beats : '0;

  lup_lane_feeder_occupancy #(
    .Depth     (SegQueueDepth),
    .BeatsWidth(BeatsWidth),
    .StgWidth  (HStgAddrWidth)
  ) u_occupancy (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .push_i       (push),
    .push_slot_i  (seg_i.slot),
    .pop_i        (pop),
    .pop_slot_i   (head.slot),
    .queue_count_i(queue_count),
    .cur_words_i  (free_cur),
    .nxt_words_i  (free_nxt),
    .free_valid_o (free_valid_o),
    .free_words_o (free_words_o),
    .queued_o     (queued)
  );

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      busy_o[s] = (queued[s] != '0) || (nxt_valid_q && nxt_q.key.slot == slot_t'(s)) ||
                  (cur_valid_q && cur_q.key.slot == slot_t'(s));
    end
  end

  // assertions
`ifndef SYNTHESIS
  logic [HStgAddrWidth-1:0] ring_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_next_q <= '0;
    end else if (push) begin
      ring_next_q <= seg_i.base[HStgAddrWidth-1:0] + HStgAddrWidth'(seg_i.beats);
    end
  end

  seg_valid_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seg_valid_i && !seg_ready_o |=> seg_valid_i && $stable(
      seg_i
  ))
  else $error("H segment withdrawn or changed before it was taken");

  seg_kind_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seg_valid_i |-> seg_i.kind == SegH && seg_i.index < SymWidth'(Bpus));

  seg_ring_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push |-> seg_i.base[HStgAddrWidth-1:0] == ring_next_q)
  else $error("H segment not contiguous with the one before it in the H ring");

  seg_beats_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push |-> seg_i.beats != '0 && seg_i.beats <= BeatsWidth'((LanePath ? 4 : 2) * Users))
  else $error("H segment larger than one column per user and basepoint");

  stride15_units_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_valid && head_ctx.stride15 |->
    head.index == '0 || (!LanePath && head.index == SymWidth'(LastUnit)))
  else $error("stride-15 H segment for a unit other than the first or last");

  first_unit_served_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) nxt_valid_q |-> nxt_q.bpu_lo_valid)
  else $error("H frame without its first basepoint");

  h_unit_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue |-> (nxt_targets & unit_busy_q) == '0)
  else $error("H frame issued to a busy basepoint unit");

  done_from_busy_unit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (bpu_done_i & ~unit_busy_q) == '0)
  else $error("done from a basepoint unit that was given no H frame");

  frame_contiguous_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cur_valid_q && cur_count_q != LastIndex |=>
    cur_valid_q && cur_count_q == $past(
      cur_count_q
  ) + 1'b1 && $stable(
      cur_q
  ))
  else $error("H frame interrupted");

  one_frame_on_port_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> port_free)
  else $error("H frame issued while another one holds its port");

  word1_in_time_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cur_valid_q && cur_count_q == HalfIndex |-> !cur_loading_q)
  else $error("second staging word of a column not loaded by mid-frame");

  frees_in_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(done_word1 && drop))
  else $error("two H segments retired in one cycle");

  slot_idle_at_start_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_start_i.valid |-> !busy_o[job_start_i.slot])
  else $error("job started in a slot that still holds H segments");

  head_context_current_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_valid |-> head_ctx.last_group == job_ctx_i[head.slot].groups - 1'b1 &&
    head_ctx.last_mask == job_ctx_i[head.slot].last_mask &&
    head_ctx.columns == job_ctx_i[head.slot].columns &&
    head_ctx.stride15 == job_ctx_i[head.slot].stride15 &&
    head_ctx.beamspace == job_ctx_i[head.slot].beamspace)
  else $error("H segment decoded against a context that changed in the cycle before");

  next_columns_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    nxt_valid_q |-> nxt_q.columns != '0 && nxt_q.columns <= UserCntWidth'(Users) &&
    nxt_q.beats == BeatsWidth'((nxt_q.bpu_hi_valid ? 4 : 2) * nxt_q.columns))
  else $error("H frame size does not match the job's column count");
`endif

endmodule
