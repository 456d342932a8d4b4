module lup_lane_feeder_seq
  import lup_pkg::*;
#(
  parameter cfg_t        Cfg           = CfgFr2,
  parameter int unsigned SegQueueDepth = 4
) (
  input  logic                                           clk_i,
  input  logic                                           rst_ni,
  input  job_ctx_array_t                                 job_ctx_i,
  input  job_start_t                                     job_start_i,
  input  logic           [       Slots-1:0]              kill_i,
  input  logic                                           seg_valid_i,
  output logic                                           seg_ready_o,
  input  seg_t                                           seg_i,
  input  bpu_halves_t    [        Bpus-1:0]              half_ready_i,
  input  logic                                           pair_valid_i,
  input  slot_t                                          pair_slot_i,
  input  logic                                           pair_i,
  output logic           [       Slots-1:0]              pair_ready_o,
  input  logic                                           llr_credit_valid_i,
  input  logic           [UserCntWidth-1:0]              llr_credit_i,
  input  logic                                           hold_i,
  output logic                                           frame_busy_o,
  output logic                                           load_start_o,
  output logic                                           load_word_o,
  output logic                                           load_prior_o,
  output frame_kind_e                                    load_kind_o,
  output logic           [StgAddrWidth-1:0]              load_base_o,
  output logic           [UserCntWidth-1:0]              load_columns_o,
  output lane_mask_t                                     load_mask_o,
  input  logic                                           load_busy_i,
  input  logic                                           load_done_i,
  input  logic                                           load_done_word_i,
  input  logic                                           load_done_prior_i,
  output logic                                           prior_start_o,
  output logic                                           prior_soft_o,
  output logic           [UserCntWidth-1:0]              prior_users_o,
  output logic           [       Users-1:0][QmWidth-1:0] prior_qm_o,
  output logic           [       Users-1:0][QmWidth-1:0] prior_load_qm_o,
  output logic                                           beat_valid_o,
  output logic                                           beat_sof_o,
  output logic                                           beat_eof_o,
  output logic           [ AntIdxWidth-1:0]              beat_index_o,
  output frame_tag_t                                     beat_tag_o,
  output logic                                           beat_eoj_o,
  output slot_t                                          beat_eoj_slot_o,
  output logic                                           free_valid_o,
  output logic           [  StgAddrWidth:0]              free_words_o,
  output logic                                           wait_valid_o,
  output slot_t                                          wait_slot_o,
  output group_t                                         wait_group_o,
  output logic           [       Slots-1:0]              busy_o,
  output logic                                           act_o
);

  localparam int unsigned BeatsWidth = $bits(seg_i.beats);
  localparam int unsigned QueueCntWidth = $clog2(SegQueueDepth + 1);
  localparam int unsigned CreditWidth = $bits(Cfg.llr_queue_entries);
  localparam int unsigned BasepointStride = 5;
  localparam int unsigned Halves = 2;
  localparam int unsigned HeldSegments = 7;
  localparam int unsigned HeldWidth = $clog2(HeldSegments + 1);
  localparam logic [AntIdxWidth-1:0] LastIndex = AntIdxWidth'(Antennas - 1);
  localparam logic [AntIdxWidth-1:0] HalfIndex = AntIdxWidth'(Antennas / 2);

  typedef logic [CreditWidth-1:0] credit_t;

  // a segment decoded against its job context, with the units of either stride-15 pair
  typedef struct packed {
    seg_kind_e                     kind;
    logic                          err;
    frame_tag_t                    tag;
    logic [UserCntWidth-1:0]       users;
    logic [UserCntWidth-1:0]       columns;
    logic [StgAddrWidth-1:0]       base;
    logic [BeatsWidth-1:0]         beats;
    logic [StgAddrWidth-1:0]       prior_base;
    logic [Users-1:0][QmWidth-1:0] qm;
    logic [Bpus-1:0]               targets;
    logic [Bpus-1:0]               pair_targets;
  } item_t;

  // the job context fields that shape a frame
  typedef struct packed {
    group_t                        last_group;
    lane_mask_t                    last_mask;
    logic [SymWidth-1:0]           last_index;
    logic [MaxSymbols-1:0]         set_starts;
    logic [UserCntWidth-1:0]       users;
    logic [UserCntWidth-1:0]       columns;
    logic                          stride15;
    logic                          beamspace;
    logic                          soft_input;
    logic [Users-1:0][QmWidth-1:0] qm;
  } ctx_view_t;

  // units of a stride-15 pair, the second only when lane 15 holds a basepoint
  function automatic logic [Bpus-1:0] pair_units(logic pair, logic right_served);
    logic [Bpus-1:0] targets;
    targets = '0;
    targets[pair_unit(pair, 1'b0)] = 1'b1;
    targets[pair_unit(pair, 1'b1)] = right_served;
    return targets;
  endfunction

  function automatic item_t decode(seg_t seg, logic [StgAddrWidth-1:0] prior_base, ctx_view_t ctx);
    item_t                   item;
    lane_mask_t              group_mask;
    logic       [  Bpus-1:0] served;
    logic       [SymWidth:0] next_index;
    logic                    set_ends;

    group_mask = (seg.group == ctx.last_group) ? ctx.last_mask : '1;

    // unit k serves the basepoint at lane 5k
    for (int k = 0; k < Bpus; k++) begin
      served[k] = group_mask[BasepointStride*k];
    end

    next_index = {1'b0, seg.index} + 1'b1;
    set_ends = next_index < (SymWidth + 1)'(MaxSymbols) && ctx.set_starts[next_index[SymWidth-1:0]];

    item = '0;
    item.kind = seg.kind;
    item.err = seg.err;
    item.users = ctx.users;
    item.columns = ctx.columns;
    item.base = seg.base;
    item.beats = seg.beats;
    item.qm = ctx.qm;

    item.prior_base = prior_base;
    item.tag.kind = FrameY;
    item.tag.slot = seg.slot;
    item.tag.group = seg.group;
    item.tag.set = seg.set;
    item.tag.index = seg.index;
    item.tag.stride15 = ctx.stride15;
    item.tag.beamspace = ctx.beamspace;
    item.tag.soft_input = ctx.soft_input;
    item.tag.lane_mask = group_mask;
    item.tag.last = (seg.index == ctx.last_index) || set_ends;

    // at stride 15 the units of pair 0, and of pair 1 beside them
    if (ctx.stride15) begin
      item.targets      = pair_units(1'b0, served[Bpus-1]);
      item.pair_targets = pair_units(1'b1, served[Bpus-1]);
    end else begin
      item.targets = served;
    end
    return item;
  endfunction

  // segment queue
  logic                                              head_valid;
  logic                                              pop;
  seg_t                                              head;
  ctx_view_t                                         head_ctx;
  ctx_view_t  [        Slots-1:0]                    ctx_d;
  ctx_view_t  [        Slots-1:0]                    ctx_q;
  logic                                              push;
  seg_entry_t                                        queue_in;
  seg_entry_t                                        head_entry;
  logic       [QueueCntWidth-1:0]                    queue_count;
  logic       [        Slots-1:0][QueueCntWidth-1:0] queued;

  // next item, word 0 loaded ahead of issue
  logic                                              nxt_valid_q;
  item_t                                             nxt_q;
  logic                                              nxt_loading_q;
  logic                                              nxt_loaded_q;
  logic                                              nxt_prior_loading_q;
  logic                                              nxt_prior_loaded_q;

  // frame being read out, word 1 loaded during its first half
  logic                                              cur_valid_q;
  logic       [  AntIdxWidth-1:0]                    cur_count_q;
  frame_tag_t                                        cur_tag_q;
  logic       [   BeatsWidth-1:0]                    cur_beats_q;
  logic                                              cur_loading_q;

  logic                                              tok_valid_q;
  slot_t                                             tok_slot_q;

  logic       [         Bpus-1:0]                    half_match_q;
  credit_t                                           credit_q;

  // unit pairs of the stride-15 group-segments whose H frames went out, per slot
  logic       [        Slots-1:0]                    held_pair_q;
  logic       [        Slots-1:0][    HeldWidth-1:0] held_count_q;
  logic                                              pair_sel;
  logic                                              pair_ok;
  logic                                              pair_sel_q;
  logic                                              pair_ok_q;
  logic                                              pair_done;

  logic                                              nxt_frame;
  logic                                              nxt_drop_pending;
  logic                                              act_free;
  logic                                              region0_free;
  logic                                              halves_first;
  logic                                              halves_second;
  logic                                              halves_ok;
  logic                                              credit_ok;
  logic                                              drop;
  logic                                              issue_frame;
  logic                                              issue_token;
  logic                                              start_word0;
  logic                                              start_prior;
  logic                                              priors_ok;
  logic                                              done_prior;
  logic                                              done_word0;
  logic                                              done_word1;
  credit_t                                           credit_take;
  credit_t                                           credit_give;
  logic       [   BeatsWidth-1:0]                    free_cur;
  logic       [   BeatsWidth-1:0]                    free_nxt;

  assign push = seg_valid_i && seg_ready_o;

  // The prior words close the segment, one for each user. Their base is formed as the segment
  // is queued, which keeps the add off the decode path.
  assign head = head_entry.seg;

  always_comb begin
    queue_in = '0;
    queue_in.seg = seg_i;
    queue_in.prior_base = seg_i.base + StgAddrWidth'(seg_i.beats) -
                          StgAddrWidth'(job_ctx_i[seg_i.slot].users);
  end

  lup_fifo #(
    .Depth    (SegQueueDepth),
    .data_t   (seg_entry_t),
    .WriteFree(1'b1)
  ) u_seg_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (seg_valid_i),
    .in_ready_o (seg_ready_o),
    .in_data_i  (queue_in),
    .out_valid_o(head_valid),
    .out_ready_i(pop),
    .out_data_o (head_entry),
    .count_o    (queue_count)
  );

  // The context view is registered to keep the context port off the decode
  // path. A slot's context changes only when its job starts, and the slot then
  // holds no segment, so the one-cycle lag is never seen.
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      ctx_d[s].last_group = job_ctx_i[s].groups - 1'b1;
      ctx_d[s].last_mask  = job_ctx_i[s].last_mask;
      ctx_d[s].last_index = job_ctx_i[s].nsym - 1'b1;
      ctx_d[s].set_starts = job_ctx_i[s].set_starts;
      ctx_d[s].users      = job_ctx_i[s].users;
      ctx_d[s].columns    = job_ctx_i[s].columns;
      ctx_d[s].stride15   = job_ctx_i[s].stride15;
      ctx_d[s].beamspace  = job_ctx_i[s].beamspace;
      ctx_d[s].soft_input = job_ctx_i[s].soft_input;
      ctx_d[s].qm         = job_ctx_i[s].qm;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q <= '0;
    end else begin
      ctx_q <= ctx_d;
    end
  end

  assign head_ctx = ctx_q[head.slot];

  // issue conditions
  assign nxt_frame = nxt_valid_q && (nxt_q.kind != SegEoj);
  assign nxt_drop_pending = nxt_frame && (nxt_q.err || kill_i[nxt_q.tag.slot]);
  assign act_free = !cur_valid_q || (cur_count_q == LastIndex);
  assign region0_free = !cur_valid_q || (cur_count_q >= HalfIndex);
  assign halves_first = (nxt_q.targets & ~half_match_q) == '0;
  assign halves_second = (nxt_q.pair_targets & ~half_match_q) == '0;
  assign halves_ok = pair_sel_q ? halves_second : halves_first;
  assign credit_ok = credit_q >= credit_t'(nxt_q.users);

  // Drops wait for the frame ahead to finish its reads so that words are freed in ring order.
  assign drop = nxt_drop_pending && !nxt_loading_q && !nxt_prior_loading_q && !cur_loading_q;

  assign priors_ok = !nxt_q.tag.soft_input || nxt_prior_loaded_q;

  assign issue_frame = nxt_frame && !nxt_drop_pending && nxt_loaded_q && act_free &&
                       !cur_loading_q && !load_busy_i && !hold_i && halves_ok && credit_ok &&
                       priors_ok && pair_ok_q;

  assign issue_token = nxt_valid_q && (nxt_q.kind == SegEoj) && act_free && !cur_loading_q &&
                       !hold_i && (credit_q != '0);

  // A soft-input frame's prior words are read first, because they need no free turn region.
  assign start_prior = nxt_frame && nxt_q.tag.soft_input && !nxt_drop_pending &&
                       !nxt_prior_loaded_q && !nxt_prior_loading_q && !nxt_loading_q &&
                       !cur_loading_q && !load_busy_i;

  assign start_word0 = nxt_frame && !nxt_drop_pending && !nxt_loaded_q && !nxt_loading_q &&
                       !cur_loading_q && !load_busy_i && region0_free && !start_prior &&
                       !nxt_prior_loading_q;

  assign pop = head_valid && (!nxt_valid_q || drop || issue_frame || issue_token);

  assign done_prior = load_done_i && load_done_prior_i;
  assign done_word0 = load_done_i && !load_done_prior_i && !load_done_word_i;
  assign done_word1 = load_done_i && !load_done_prior_i && load_done_word_i;

  // word 0 ahead of issue, word 1 from the issue cycle on
  assign load_start_o = start_word0 || issue_frame || start_prior;
  assign load_word_o = issue_frame;
  assign load_prior_o = start_prior;
  assign load_kind_o = FrameY;
  assign load_base_o = start_prior ? nxt_q.prior_base : nxt_q.base;
  assign load_columns_o = start_prior ? nxt_q.users : nxt_q.columns;
  assign load_mask_o = nxt_q.tag.lane_mask;

  // prior fields of the next frame, taken over at its issue
  assign prior_start_o = issue_frame;
  assign prior_soft_o = nxt_q.tag.soft_input;
  assign prior_users_o = nxt_q.users;
  assign prior_qm_o = nxt_q.qm;
  assign prior_load_qm_o = nxt_q.qm;

  // prior words of the next item
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nxt_prior_loading_q <= 1'b0;
      nxt_prior_loaded_q  <= 1'b0;
    end else if (pop || drop || issue_frame || issue_token) begin
      nxt_prior_loading_q <= 1'b0;
      nxt_prior_loaded_q  <= 1'b0;
    end else if (start_prior) begin
      nxt_prior_loading_q <= 1'b1;
    end else if (done_prior) begin
      nxt_prior_loading_q <= 1'b0;
      nxt_prior_loaded_q  <= 1'b1;
    end
  end

  // next item
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nxt_valid_q   <= 1'b0;
      nxt_q         <= '0;
      nxt_loading_q <= 1'b0;
      nxt_loaded_q  <= 1'b0;
    end else if (pop) begin
      nxt_valid_q   <= 1'b1;
      nxt_q         <= decode(head, head_entry.prior_base, head_ctx);
      nxt_loading_q <= 1'b0;
      nxt_loaded_q  <= 1'b0;
    end else if (drop || issue_frame || issue_token) begin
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

  // read-out
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q   <= 1'b0;
      cur_count_q   <= '0;
      cur_tag_q     <= '0;
      cur_beats_q   <= '0;
      cur_loading_q <= 1'b0;
    end else if (issue_frame) begin
      cur_valid_q    <= 1'b1;
      cur_count_q    <= '0;
      cur_tag_q      <= nxt_q.tag;
      cur_tag_q.pair <= pair_sel_q;
      cur_beats_q    <= nxt_q.beats;
      cur_loading_q  <= 1'b1;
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
      tok_valid_q <= 1'b0;
      tok_slot_q  <= '0;
      act_o       <= 1'b0;
    end else begin
      tok_valid_q <= issue_token;
      tok_slot_q  <= nxt_q.tag.slot;
      act_o       <= issue_frame;
    end
  end

  assign beat_valid_o    = cur_valid_q;
  assign beat_sof_o      = cur_valid_q && (cur_count_q == '0);
  assign beat_eof_o      = cur_valid_q && (cur_count_q == LastIndex);
  assign beat_index_o    = cur_count_q;
  assign beat_tag_o      = cur_tag_q;
  assign beat_eoj_o      = tok_valid_q;
  assign beat_eoj_slot_o = tok_slot_q;
  assign frame_busy_o    = cur_valid_q && (cur_count_q != LastIndex);

  // Y frame waiting for issue
  assign wait_valid_o    = nxt_valid_q && (nxt_q.kind == SegY);
  assign wait_slot_o     = nxt_q.tag.slot;
  assign wait_group_o    = nxt_q.tag.group;

  // A new next item sees a stale match for one cycle only, and it cannot issue before its
  // word 0 is loaded, which takes longer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_match_q <= '0;
    end else begin
      for (int k = 0; k < Bpus; k++) begin
        half_match_q[k] <= 1'b0;
        for (int h = 0; h < Halves; h++) begin
          if (half_ready_i[k][h].valid && half_ready_i[k][h].slot == nxt_q.tag.slot &&
              half_ready_i[k][h].group == nxt_q.tag.group &&
              half_ready_i[k][h].set == nxt_q.tag.set) begin
            half_match_q[k] <= 1'b1;
          end
        end
      end
    end
  end

  // Pairs come from the H sequencer as each stride-15 group-segment's first H frame issues, and
  // leave with the group-segment's last Y frame or when the slot is killed. A slot's group-segments
  // are consecutive in the H stream, so the pairs it holds alternate, and the oldest pair and a
  // count describe them.
  assign pair_done = issue_frame && nxt_q.tag.stride15 && nxt_q.tag.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_pair_q  <= '0;
      held_count_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        logic push_pair;
        logic pop_pair;
        push_pair = pair_valid_i && pair_slot_i == slot_t'(s);
        pop_pair  = pair_done && nxt_q.tag.slot == slot_t'(s);
        if (kill_i[s]) begin
          held_count_q[s] <= '0;
        end else begin
          held_count_q[s] <= held_count_q[s] + HeldWidth'(push_pair) - HeldWidth'(pop_pair);
          if (push_pair && (held_count_q[s] == '0 || (pop_pair && held_count_q[s] == HeldWidth'(1)))) begin
            held_pair_q[s] <= pair_i;
          end else if (pop_pair) begin
            held_pair_q[s] <= !held_pair_q[s];
          end
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      pair_ready_o[s] = held_count_q[s] != HeldWidth'(HeldSegments);
    end
  end

  // The next item's pair is registered to keep the slot select off the issue path. It lags the
  // held pairs by one cycle, which no issue sees: a new next item waits longer for its word 0,
  // and the halves of a group-segment are ready long after its pair arrived.
  assign pair_sel = nxt_q.tag.stride15 && held_pair_q[nxt_q.tag.slot];
  assign pair_ok  = !nxt_q.tag.stride15 || (held_count_q[nxt_q.tag.slot] != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_sel_q <= 1'b0;
      pair_ok_q  <= 1'b0;
    end else begin
      pair_sel_q <= pair_sel;
      pair_ok_q  <= pair_ok;
    end
  end

  // LLR queue credit
  always_comb begin
    credit_take = '0;
    if (issue_frame) begin
      credit_take = credit_t'(nxt_q.users);
    end else if (issue_token) begin
      credit_take = credit_t'(1);
    end
    credit_give = llr_credit_valid_i ? credit_t'(llr_credit_i) : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= Cfg.llr_queue_entries;
    end else begin
      credit_q <= credit_q - credit_take + credit_give;
    end
  end

  // ring words back to the read DMA
  assign free_cur = done_word1 ? cur_beats_q : '0;
  assign free_nxt = (drop || issue_token) ? nxt_q.beats : '0;

  lup_lane_feeder_occupancy #(
    .Depth     (SegQueueDepth),
    .BeatsWidth(BeatsWidth),
    .StgWidth  (StgAddrWidth)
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
      busy_o[s] = (queued[s] != '0) || (held_count_q[s] != '0) ||
                  (nxt_valid_q && nxt_q.tag.slot == slot_t'(s)) ||
                  (cur_valid_q && cur_tag_q.slot == slot_t'(s)) ||
                  (tok_valid_q && tok_slot_q == slot_t'(s));
    end
  end

  // assertions
`ifndef SYNTHESIS
  logic [       Slots-1:0] ended_q;
  logic [StgAddrWidth-1:0] ring_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ended_q     <= '0;
      ring_next_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (job_start_i.valid && job_start_i.slot == slot_t'(s)) begin
          ended_q[s] <= 1'b0;
        end else if (issue_token && nxt_q.tag.slot == slot_t'(s)) begin
          ended_q[s] <= 1'b1;
        end
      end
      if (push) begin
        ring_next_q <= seg_i.base + StgAddrWidth'(seg_i.beats);
      end
    end
  end

  seg_valid_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seg_valid_i && !seg_ready_o |=> seg_valid_i && $stable(
      seg_i
  ))
  else $error("segment withdrawn or changed before it was taken");

  seg_kind_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seg_valid_i |-> seg_i.kind inside {SegY, SegEoj})
  else $error("H segment on the Y segment stream");

  seg_ring_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push && seg_i.beats != '0 |-> seg_i.base == ring_next_q)
  else $error("segment not contiguous with the one before it in the staging ring");

  pair_current_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_frame |-> pair_sel_q == pair_sel && pair_ok_q == pair_ok)
  else $error("Y frame issued with the pair of an earlier next item or held state");

  carried_pair_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_frame && nxt_q.tag.stride15 |->
    (pair_sel ? halves_second && !halves_first : halves_first && !halves_second))
  else $error("ready halves of a stride-15 Y frame not in the pair its H frames took");

  pair_alternates_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pair_valid_i && held_count_q[pair_slot_i] != '0 && !kill_i[pair_slot_i] |->
    pair_i == (held_pair_q[pair_slot_i] ^ held_count_q[pair_slot_i][0]))
  else $error("unit pair of a slot's group-segment not the other of the one before");

  pair_with_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pair_valid_i |-> pair_ready_o[pair_slot_i])
  else $error("unit pair given to a slot that holds the most it can");

  credit_not_negative_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_take <= credit_q)
  else $error("LLR queue credit would go negative");

  credit_not_above_start_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    credit_q <= Cfg.llr_queue_entries &&
    ({1'b0, credit_q} - {1'b0, credit_take} + {1'b0, credit_give}) <=
    {1'b0, Cfg.llr_queue_entries})
  else $error("LLR queue credit above its start value");

  frame_contiguous_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cur_valid_q && cur_count_q != LastIndex |=>
    cur_valid_q && cur_count_q == $past(
      cur_count_q
  ) + 1'b1 && $stable(
      cur_tag_q
  ))
  else $error("frame interrupted");

  prior_words_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_frame && nxt_q.tag.soft_input |-> nxt_prior_loaded_q && !nxt_prior_loading_q)
  else $error("soft-input frame issued before its prior words were read");

  prior_load_alone_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_prior |-> nxt_prior_loading_q && !nxt_loading_q && !cur_loading_q)
  else $error("prior words read beside a word load");

  prior_words_in_segment_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    nxt_frame && nxt_q.tag.soft_input |->
    32'(nxt_q.beats) == 32'(nxt_q.users) + 2 * $countones(
      nxt_q.tag.lane_mask
  ))
  else $error("soft-input segment without one prior word for each user");

  word1_in_time_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cur_valid_q && cur_count_q == HalfIndex |-> !cur_loading_q)
  else $error("second staging word of a lane not loaded by mid-frame");

  token_after_frames_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_token |-> queued[nxt_q.tag.slot] == '0)
  else $error("end-of-job token ahead of a segment of its job");

  no_frame_after_token_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_frame |-> !ended_q[nxt_q.tag.slot])
  else $error("frame issued after its job's end-of-job token");

  frees_in_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(done_word1 && (drop || issue_token)))
  else $error("two segments retired in one cycle");

  slot_idle_at_start_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_start_i.valid |-> !busy_o[job_start_i.slot])
  else $error("job started in a slot that still holds segments");

  prior_base_current_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_valid |->
    head_entry.prior_base == head.base + StgAddrWidth'(head.beats) - StgAddrWidth'(head_ctx.users))
  else $error("prior base of a segment formed against a context that changed since");

  head_context_current_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_valid |-> head_ctx == ctx_d[head.slot])
  else $error("segment decoded against a context that changed in the cycle before");

  next_users_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    nxt_frame |-> nxt_q.users != '0 && nxt_q.users <= nxt_q.columns &&
    nxt_q.columns <= UserCntWidth'(Users));
`endif

endmodule
