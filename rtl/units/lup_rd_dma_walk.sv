module lup_rd_dma_walk
  import lup_pkg::*;
#(
  parameter type walk_seg_t = logic,
  parameter int unsigned SegCredits = 32
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  job_ctx_array_t                  job_ctx_i,
  input  job_start_t                      job_start_i,
  input  logic           [     Slots-1:0] kill_i,
  input  logic                            stg_free_valid_i,
  input  logic           [StgAddrWidth:0] stg_free_words_i,
  input  logic                            seg_done_i,
  input  slot_t                           seg_done_slot_i,
  output logic                            out_valid_o,
  input  logic                            out_ready_i,
  output walk_seg_t                       out_o,
  output logic           [     Slots-1:0] busy_o
);

  localparam int unsigned BeatShift = $clog2(RdDataWidth / 8);
  localparam int unsigned VectorBeats = 2;
  localparam int unsigned GroupStride = Lanes * VectorBeats * (RdDataWidth / 8);
  localparam int unsigned QuadLanes = Lanes / Bpus;
  localparam int unsigned QuadShift = $clog2(QuadLanes * VectorBeats);
  localparam int unsigned BeatsWidth = SegBeatsWidth;
  localparam int unsigned QuadWidth = 3;
  localparam int unsigned CreditWidth = StgAddrWidth + 1;
  localparam int unsigned SegCreditWidth = $clog2(SegCredits + 1);
  localparam int unsigned PriorStrideWidth = GroupWidth + UserCntWidth;

  // the other slot is taken as the complement of the current one
  if (Slots != 2) begin : g_bad_slots
    $error("lup_rd_dma_walk: Slots must be 2, got %0d", Slots);
  end

  typedef enum logic [1:0] {
    WalkIdle,
    WalkData,
    WalkEnd
  } walk_state_e;

  walk_state_e state_q;
  walk_state_e state_d;
  slot_t cur_slot_q;
  slot_t cur_slot_d;
  slot_t other_slot;
  group_t group_q;
  group_t group_d;
  logic [SymWidth-1:0] sym_q;
  logic [SymWidth-1:0] sym_d;
  set_t set_q;
  set_t set_d;
  logic [Slots-1:0] started_q;
  logic [Slots-1:0] started_d;
  addr_t y_group_q;
  addr_t y_group_d;
  addr_t y_offset_q;
  addr_t y_offset_d;

  // prior blocks of soft-input jobs, (g, 0) and (g, s)
  addr_t prior_group_q;
  addr_t prior_group_d;
  addr_t prior_sym_q;
  addr_t prior_sym_d;
  addr_t prior_next_group;
  addr_t prior_user_stride;
  addr_t prior_sym_stride;
  logic [Slots-1:0][PriorStrideWidth-1:0] blocks_per_sym_q;
  logic [Slots-1:0][UserCntWidth-1:0] prior_users_q;
  addr_t [Slots-1:0] prior_base_q;

  logic [CreditWidth-1:0] stg_credit;
  logic [StgAddrWidth-1:0] stg_wptr;
  logic [SegCreditWidth-1:0] seg_credit;

  // candidate segment
  seg_kind_e cand_kind;
  logic [QuadWidth-1:0] cand_mask;
  logic [QuadWidth-1:0] cand_quads;
  logic [BeatsWidth-1:0] cand_beats;
  logic [BeatsWidth-1:0] cand_prior_beats;
  addr_t cand_addr;
  logic cand_emits;
  logic fire;

  group_t cur_groups;
  logic [SymWidth-1:0] cur_nsym;
  addr_t cur_pitch;
  logic cur_last_group;
  logic cur_last_sym;
  logic next_set_start;
  logic [15:0] cur_starts;
  logic cur_soft;

  assign other_slot = ~cur_slot_q;
  assign cur_groups = job_ctx_i[cur_slot_q].groups;
  assign cur_nsym = job_ctx_i[cur_slot_q].nsym;
  assign cur_pitch = job_ctx_i[cur_slot_q].y_pitch;
  assign cur_last_group = group_q == cur_groups - GroupWidth'(1);
  assign cur_last_sym = sym_q == cur_nsym - SymWidth'(1);
  assign cur_starts = 16'(job_ctx_i[cur_slot_q].set_starts);
  assign next_set_start = cur_starts[sym_q+SymWidth'(1)];
  assign cur_soft = job_ctx_i[cur_slot_q].soft_input;

  // Prior strides and base of a job are taken at its start, which keeps the context port off
  // the address adds. The walk reads them from the cycle after.
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < Slots; s++) begin
      if (job_start_i.valid && job_start_i.slot == slot_t'(s)) begin
        blocks_per_sym_q[s] <= PriorStrideWidth'(job_ctx_i[s].groups) *
                               PriorStrideWidth'(job_ctx_i[s].users);
        prior_users_q[s] <= job_ctx_i[s].users;
        prior_base_q[s] <= job_ctx_i[s].prior_base;
      end
    end
  end

  assign prior_user_stride = addr_t'(prior_users_q[cur_slot_q]) << BeatShift;
  assign prior_sym_stride = addr_t'(blocks_per_sym_q[cur_slot_q]) << BeatShift;
  assign prior_next_group = prior_group_q + prior_user_stride;

  assign cand_kind = (state_q == WalkEnd) ? SegEoj : SegY;
  assign cand_emits = state_q inside {WalkData, WalkEnd};

  // segment size from the group shape
  always_comb begin
    cand_mask = {
      job_ctx_i[cur_slot_q].last_mask[4*QuadLanes-1],
      job_ctx_i[cur_slot_q].last_mask[3*QuadLanes-1],
      job_ctx_i[cur_slot_q].last_mask[2*QuadLanes-1]
    };
    cand_quads = QuadWidth'(4);
    if (cur_last_group) begin
      if (cand_mask[2]) cand_quads = QuadWidth'(4);
      else if (cand_mask[1]) cand_quads = QuadWidth'(3);
      else if (cand_mask[0]) cand_quads = QuadWidth'(2);
      else cand_quads = QuadWidth'(1);
    end

    cand_prior_beats = '0;
    if (cand_kind == SegY && cur_soft) begin
      cand_prior_beats = BeatsWidth'(job_ctx_i[cur_slot_q].users);
    end

    if (cand_kind == SegY) begin
      cand_beats = (BeatsWidth'(cand_quads) << QuadShift) + cand_prior_beats;
      cand_addr  = y_group_q + y_offset_q;
    end else begin
      cand_beats = '0;
      cand_addr  = '0;
    end
  end

  // A kill ends the job's run at once, and its end-of-job marker goes behind
  // every segment already walked.
  assign fire = cand_emits
      && !(state_q == WalkData && kill_i[cur_slot_q])
      && out_ready_i
      && (seg_credit != '0)
      && (stg_credit >= CreditWidth'(cand_beats));

  // The segment output is a push interface. Valid is raised only with the
  // consumer's ready, which must be its registered room, as a FIFO gives,
  // or a loop forms through the walker.
  assign out_valid_o = fire;

  always_comb begin
    out_o = '0;
    out_o.kind = cand_kind;
    out_o.slot = cur_slot_q;
    out_o.group = group_q;
    out_o.set = set_q;
    out_o.index = sym_q;
    out_o.addr = cand_addr;
    out_o.beats = cand_beats;
    out_o.prior_addr = prior_sym_q;
    out_o.prior_beats = cand_prior_beats;
    out_o.base = stg_wptr;
  end

  // walk sequence
  always_comb begin
    state_d = state_q;
    cur_slot_d = cur_slot_q;
    group_d = group_q;
    sym_d = sym_q;
    set_d = set_q;
    started_d = started_q;
    y_group_d = y_group_q;
    y_offset_d = y_offset_q;
    prior_group_d = prior_group_q;
    prior_sym_d = prior_sym_q;

    unique case (state_q)
      WalkIdle: begin
        if (started_q[other_slot] || started_q[cur_slot_q]) begin
          if (started_q[other_slot]) cur_slot_d = other_slot;
          group_d = '0;
          sym_d = '0;
          set_d = '0;
          y_group_d = job_ctx_i[cur_slot_d].y_base;
          y_offset_d = '0;
          prior_group_d = prior_base_q[cur_slot_d] + addr_t'(PriorHeaderBytes);
          prior_sym_d = prior_group_d;
          state_d = kill_i[cur_slot_d] ? WalkEnd : WalkData;
        end
      end

      WalkData: begin
        if (kill_i[cur_slot_q]) begin
          state_d = WalkEnd;
        end else if (fire) begin
          if (cur_last_sym) begin
            sym_d = '0;
            set_d = '0;
            y_offset_d = '0;
            if (cur_last_group) begin
              state_d = WalkEnd;
            end else begin
              group_d = group_q + GroupWidth'(1);
              y_group_d = y_group_q + addr_t'(GroupStride);
              prior_group_d = prior_next_group;
              prior_sym_d = prior_next_group;
            end
          end else begin
            sym_d = sym_q + SymWidth'(1);
            if (next_set_start) set_d = set_q + SetWidth'(1);
            y_offset_d  = y_offset_q + cur_pitch;
            prior_sym_d = prior_sym_q + prior_sym_stride;
          end
        end
      end

      WalkEnd: begin
        if (fire) begin
          started_d[cur_slot_q] = 1'b0;
          state_d = WalkIdle;
        end
      end

      default: state_d = WalkIdle;
    endcase

    for (int s = 0; s < Slots; s++) begin
      if (job_start_i.valid && job_start_i.slot == slot_t'(s)) started_d[s] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WalkIdle;
      cur_slot_q <= slot_t'(Slots - 1);
      group_q <= '0;
      sym_q <= '0;
      set_q <= '0;
      started_q <= '0;
    end else begin
      state_q <= state_d;
      cur_slot_q <= cur_slot_d;
      group_q <= group_d;
      sym_q <= sym_d;
      set_q <= set_d;
      started_q <= started_d;
    end
  end

  // address pointers are qualified by the walk state
  always_ff @(posedge clk_i) begin
    y_group_q <= y_group_d;
    y_offset_q <= y_offset_d;
    prior_group_q <= prior_group_d;
    prior_sym_q <= prior_sym_d;
  end

  // staging, segment and per-slot credit
  lup_rd_dma_credit #(
    .RingWords(StagingWords),
    .RingAddrWidth(StgAddrWidth),
    .SegCredits(SegCredits)
  ) u_credit (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .free_valid_i(stg_free_valid_i),
    .free_words_i(stg_free_words_i),
    .take_i      (fire),
    .take_beats_i(cand_beats),
    .take_slot_i (cur_slot_q),
    .done_i      (seg_done_i),
    .done_slot_i (seg_done_slot_i),
    .started_i   (started_q),
    .words_o     (stg_credit),
    .wptr_o      (stg_wptr),
    .segs_o      (seg_credit),
    .busy_o      (busy_o)
  );

  // assertions
`ifndef SYNTHESIS
  for (genvar s = 0; s < Slots; s++) begin : g_slot_assert
    start_on_free_slot_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        job_start_i.valid && job_start_i.slot == slot_t'(s) |-> !started_q[s])
    else $error("job start on a slot the walker still holds");

    start_context_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        job_start_i.valid && job_start_i.slot == slot_t'(s)
        |-> job_ctx_i[s].groups != '0 && job_ctx_i[s].nsym != '0
            && job_ctx_i[s].users != '0 && job_ctx_i[s].users <= job_ctx_i[s].columns
            && job_ctx_i[s].columns <= UserCntWidth'(Users))
    else $error("job context outside the walker's range");

    // the H walker counts sets and the Y walker reads their starts
    int unsigned start_count;

    assign start_count = $countones(job_ctx_i[s].set_starts);

    start_sets_agree_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        job_start_i.valid && job_start_i.slot == slot_t'(s)
        |-> job_ctx_i[s].set_starts[0] && 32'(job_ctx_i[s].sets) == start_count)
    else $error("set count and set starts of a job disagree");
  end

  seg_not_empty_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fire && cand_kind != SegEoj |-> cand_beats != '0 && cand_addr[BeatShift-1:0] == '0
          && (cand_prior_beats == '0 || prior_sym_q[BeatShift-1:0] == '0))
  else $error("segment with no beats or an unaligned address");

  // the prior block of group g and symbol s, by its definition
  addr_t prior_expected;

  assign prior_expected = job_ctx_i[cur_slot_q].prior_base + addr_t'(PriorHeaderBytes)
      + ((addr_t'(sym_q) * addr_t'(job_ctx_i[cur_slot_q].groups) + addr_t'(group_q))
         * addr_t'(job_ctx_i[cur_slot_q].users) << BeatShift);

  prior_block_address_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fire && cand_kind == SegY && cur_soft |-> prior_sym_q == prior_expected)
  else $error("prior block address differs from its layout");

  // the set of a Y segment counts the set starts up to its symbol
  logic [MaxSymbols-1:0] starts_so_far;

  assign starts_so_far = job_ctx_i[cur_slot_q].set_starts & MaxSymbols'((2 << sym_q) - 1);

  y_set_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fire && cand_kind == SegY |-> 32'(set_q) + 1 == $countones(
      starts_so_far
  ))
  else $error("Y segment tagged with the wrong channel set");

  // verilog_format: off
  push_only_with_room_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o |-> out_ready_i)
  else $error("segment pushed into a full consumer");

  room_lost_only_by_push_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $fell(out_ready_i) |-> $past(out_valid_o))
  else $error("consumer room lost without a push, its ready is not its room");
  // verilog_format: on
`endif

endmodule
