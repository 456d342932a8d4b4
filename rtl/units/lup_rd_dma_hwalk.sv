module lup_rd_dma_hwalk
  import lup_pkg::*;
#(
  parameter type walk_seg_t = logic,
  parameter int unsigned SegCredits = 16,
  parameter bit PairedBasepoints = 1'b0
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  job_ctx_array_t                   job_ctx_i,
  input  job_start_t                       job_start_i,
  input  logic           [      Slots-1:0] kill_i,
  input  logic                             hstg_free_valid_i,
  input  logic           [HStgAddrWidth:0] hstg_free_words_i,
  input  logic                             seg_done_i,
  input  slot_t                            seg_done_slot_i,
  output logic                             out_valid_o,
  input  logic                             out_ready_i,
  output walk_seg_t                        out_o,
  output logic           [      Slots-1:0] busy_o
);

  localparam int unsigned VectorShift = $clog2(256);
  localparam int unsigned BeatShift = $clog2(RdDataWidth / 8);
  localparam int unsigned QuadLanes = Lanes / Bpus;
  localparam int unsigned BeatsWidth = SegBeatsWidth;
  localparam int unsigned CreditWidth = HStgAddrWidth + 1;
  localparam int unsigned SegCreditWidth = $clog2(SegCredits + 1);
  localparam logic [BpuIdxWidth-1:0] LastUnit = BpuIdxWidth'(Bpus - 1);

  // the other slot is taken as the complement of the current one
  if (Slots != 2) begin : g_bad_slots
    $error("lup_rd_dma_hwalk: Slots must be 2, got %0d", Slots);
  end

  typedef enum logic [0:0] {
    HWalkIdle,
    HWalkRun
  } hwalk_state_e;

  hwalk_state_e state_q;
  hwalk_state_e state_d;
  slot_t cur_slot_q;
  slot_t cur_slot_d;
  slot_t other_slot;
  group_t group_q;
  group_t group_d;
  set_t set_q;
  set_t set_d;
  logic [BpuIdxWidth-1:0] unit_q;
  logic [BpuIdxWidth-1:0] unit_d;
  logic [Slots-1:0] started_q;
  logic [Slots-1:0] started_d;
  addr_t h_ptr_q;
  addr_t h_ptr_d;
  addr_t h_set_q;
  addr_t h_set_d;
  addr_t h_next_q;
  addr_t h_next_d;

  logic [CreditWidth-1:0] stg_credit;
  logic [HStgAddrWidth-1:0] stg_wptr;
  logic [SegCreditWidth-1:0] seg_credit;

  assign other_slot = ~cur_slot_q;

  // basepoints of the current group
  logic [2:0] cand_mask;
  logic cand_last_group;
  logic cand_last_set;
  logic [BpuIdxWidth-1:0] cand_last_unit;
  logic cand_stride15;
  logic cand_group_done;
  logic cand_two;
  logic [BpuIdxWidth-1:0] cand_next_unit;
  logic [BeatsWidth-1:0] cand_beats;
  addr_t cand_end;
  logic cand_abort;
  logic fire;

  always_comb begin
    cand_mask = {
      job_ctx_i[cur_slot_q].last_mask[4*QuadLanes-1],
      job_ctx_i[cur_slot_q].last_mask[3*QuadLanes-1],
      job_ctx_i[cur_slot_q].last_mask[2*QuadLanes-1]
    };
    cand_stride15 = job_ctx_i[cur_slot_q].stride15;
    cand_last_group = group_q == job_ctx_i[cur_slot_q].groups - GroupWidth'(1);
    cand_last_set = (SetWidth + 1)'(set_q) + (SetWidth + 1)'(1) >= job_ctx_i[cur_slot_q].sets;

    // lanes 0, 5, 10 and 15 take one quad each, so unit k is the last one
    // whose quad holds a valid lane
    cand_last_unit = LastUnit;
    if (cand_last_group) begin
      if (cand_mask[2]) cand_last_unit = BpuIdxWidth'(3);
      else if (cand_mask[1]) cand_last_unit = BpuIdxWidth'(2);
      else if (cand_mask[0]) cand_last_unit = BpuIdxWidth'(1);
      else cand_last_unit = BpuIdxWidth'(0);
    end

    // with paired basepoints a segment is one H frame, and unit_q counts frames
    if (PairedBasepoints) begin
      if (cand_stride15) begin
        cand_group_done = 1'b1;
        cand_two = cand_last_unit == LastUnit;
      end else begin
        cand_group_done = unit_q != '0 || cand_last_unit < BpuIdxWidth'(2);
        cand_two = unit_q == '0 ? cand_last_unit != '0 : cand_last_unit == LastUnit;
      end
      cand_next_unit = BpuIdxWidth'(1);
    end else if (cand_stride15) begin
      // at stride 15 lane 15 is served by the last unit
      cand_group_done = unit_q == LastUnit || cand_last_unit != LastUnit;
      cand_next_unit = LastUnit;
      cand_two = 1'b0;
    end else begin
      cand_group_done = unit_q == cand_last_unit;
      cand_next_unit = unit_q + BpuIdxWidth'(1);
      cand_two = 1'b0;
    end

    cand_beats = BeatsWidth'(job_ctx_i[cur_slot_q].columns) << (VectorShift - BeatShift);
    if (cand_two) cand_beats = cand_beats << 1;
    cand_end = h_ptr_q + (addr_t'(cand_beats) << BeatShift);
  end

  assign cand_abort = state_q == HWalkRun && kill_i[cur_slot_q];

  assign fire = state_q == HWalkRun
      && !kill_i[cur_slot_q]
      && out_ready_i
      && (seg_credit != '0)
      && (stg_credit >= CreditWidth'(cand_beats));

  // The segment output is a push interface. Valid is raised only with the
  // consumer's ready, which must be its registered room, as a FIFO gives,
  // or a loop forms through the walker.
  assign out_valid_o = fire;

  always_comb begin
    out_o = '0;
    out_o.slot = cur_slot_q;
    out_o.group = group_q;
    out_o.set = set_q;
    out_o.index = SymWidth'(unit_q);
    out_o.addr = h_ptr_q;
    out_o.beats = cand_beats;
    out_o.base = stg_wptr;
  end

  // walk sequence
  always_comb begin
    state_d = state_q;
    cur_slot_d = cur_slot_q;
    group_d = group_q;
    set_d = set_q;
    unit_d = unit_q;
    started_d = started_q;
    h_ptr_d = h_ptr_q;
    h_set_d = h_set_q;
    h_next_d = h_next_q;

    unique case (state_q)
      HWalkIdle: begin
        if (started_q[other_slot] || started_q[cur_slot_q]) begin
          if (started_q[other_slot]) cur_slot_d = other_slot;
          group_d = '0;
          set_d   = '0;
          unit_d  = '0;
          h_ptr_d = job_ctx_i[cur_slot_d].h_base;
          h_set_d = job_ctx_i[cur_slot_d].h_base;
          state_d = HWalkRun;
        end
      end

      HWalkRun: begin
        if (cand_abort) begin
          started_d[cur_slot_q] = 1'b0;
          state_d = HWalkIdle;
        end else if (fire) begin
          h_ptr_d = cand_end;
          if (set_q == '0) h_next_d = cand_end;
          if (!cand_group_done) begin
            unit_d = cand_next_unit;
          end else if (!cand_last_set) begin
            // the group in the next set is one set pitch further on
            unit_d  = '0;
            set_d   = set_q + SetWidth'(1);
            h_ptr_d = h_set_q + job_ctx_i[cur_slot_q].set_pitch;
            h_set_d = h_set_q + job_ctx_i[cur_slot_q].set_pitch;
          end else begin
            unit_d = '0;
            set_d  = '0;
            if (cand_last_group) begin
              started_d[cur_slot_q] = 1'b0;
              state_d = HWalkIdle;
            end else begin
              // the next group of set 0 starts where this group's set 0 ended
              group_d = group_q + GroupWidth'(1);
              if (set_q != '0) h_ptr_d = h_next_q;
              h_set_d = h_ptr_d;
            end
          end
        end
      end

      default: state_d = HWalkIdle;
    endcase

    for (int s = 0; s < Slots; s++) begin
      if (job_start_i.valid && job_start_i.slot == slot_t'(s)) started_d[s] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= HWalkIdle;
      cur_slot_q <= slot_t'(Slots - 1);
      group_q <= '0;
      set_q <= '0;
      unit_q <= '0;
      started_q <= '0;
    end else begin
      state_q <= state_d;
      cur_slot_q <= cur_slot_d;
      group_q <= group_d;
      set_q <= set_d;
      unit_q <= unit_d;
      started_q <= started_d;
    end
  end

  // address pointers, qualified by the walk state
  always_ff @(posedge clk_i) begin
    h_ptr_q  <= h_ptr_d;
    h_set_q  <= h_set_d;
    h_next_q <= h_next_d;
  end

  // staging, segment and per-slot credit
  lup_rd_dma_credit #(
    .RingWords(HStagingWords),
    .RingAddrWidth(HStgAddrWidth),
    .SegCredits(SegCredits)
  ) u_credit (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .free_valid_i(hstg_free_valid_i),
    .free_words_i(hstg_free_words_i),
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
    else $error("job start on a slot the H walker still holds");
  end

  seg_not_empty_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fire |-> cand_beats != '0 && h_ptr_q[BeatShift-1:0] == '0)
  else $error("H segment with no beats or an unaligned address");

  // units rise within a group-segment, sets within a group and groups within a job
  logic last_seen_q;
  slot_t last_slot_q;
  group_t last_group_q;
  set_t last_set_q;
  logic [BpuIdxWidth-1:0] last_unit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_seen_q <= 1'b0;
    end else if (fire) begin
      last_seen_q  <= 1'b1;
      last_slot_q  <= cur_slot_q;
      last_group_q <= group_q;
      last_set_q   <= set_q;
      last_unit_q  <= unit_q;
    end
  end

  group_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fire && last_seen_q && last_slot_q == cur_slot_q
      && (group_q != '0 || set_q != '0 || unit_q != '0)
      |-> (group_q == last_group_q && set_q == last_set_q && unit_q > last_unit_q)
          || (group_q == last_group_q && set_q == last_set_q + SetWidth'(1) && unit_q == '0)
          || (group_q == last_group_q + GroupWidth'(1) && set_q == '0 && unit_q == '0))
  else $error("H segment out of group-segment order");

  set_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fire |-> (SetWidth + 1)'(set_q) < job_ctx_i[cur_slot_q].sets)
  else $error("H segment of a set beyond the job's sets");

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
