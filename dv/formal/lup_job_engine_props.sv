module lup_job_engine_props
  import lup_pkg::*;
(
  input logic                                                clk_i,
  input logic                                                rst_ni,
  input logic                                                desc_rsp_valid_i,
  input logic                                                cpl_rsp_valid_i,
  input logic                                                fetch_wait,
  input logic                                                cpl_wait,
  input logic                                                allocate,
  input slot_t                                               alloc_slot,
  input logic                                                alloc_free,
  input logic           [RingIdxWidth-1:0]                   sq_head,
  input logic                                                cpl_compose,
  input slot_t                                               cpl_slot,
  input logic           [RingIdxWidth-1:0]                   cpl_index,
  input logic           [   StatWidth-1:0]                   sequence_number,
  input logic           [       Slots-1:0][             2:0] slot_state,
  input logic           [       Slots-1:0][RingIdxWidth-1:0] slot_index,
  input logic                                                fetch_busy,
  input logic                                                cpl_busy,
  input addr_t                                               sq_base,
  input addr_t                                               desc_addr,
  input logic                                                desc_addr_settled,
  input addr_t                                               cq_base,
  input logic           [RingIdxWidth-1:0]                   cq_tail,
  input addr_t                                               cpl_addr,
  input logic                                                cpl_addr_settled,
  input job_ctx_array_t                                      job_ctx,
  input job_start_t                                          job_start,
  input logic           [       Slots-1:0]                   rd_busy,
  input logic           [       Slots-1:0][             2:0] slot_timer
);

  localparam logic [2:0] SlotFree = 3'd0;
  localparam logic [2:0] SlotRun = 3'd1;
  localparam logic [2:0] SlotFlush = 3'd2;
  localparam logic [2:0] SlotDone = 3'd3;
  localparam logic [2:0] SlotHeader = 3'd4;
  localparam int unsigned SettleCycles = 4;

  localparam int unsigned OpenWidth = SlotWidth + 2;
  localparam int unsigned DescAlign = $clog2(DescriptorBytes);
  localparam int unsigned CplAlign = 5;

  typedef logic [OpenWidth-1:0] open_t;

  // one tracked job, whose completion must come at its turn with its own slot and index
  typedef struct packed {
    slot_t                   slot;
    logic [RingIdxWidth-1:0] index;
  } job_key_t;

  logic pick;
  open_t open_q;
  logic held_q;
  job_key_t key_q;
  slot_t slot_q;
  logic [RingIdxWidth-1:0] index_q;
  open_t ahead_q;

  lup_track_props #(
    .key_t    (job_key_t),
    .OpenWidth(OpenWidth)
  ) u_track (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .in_i    (allocate),
    .in_key_i(job_key_t'{alloc_slot, sq_head}),
    .out_i   (cpl_compose),
    .pick_i  (pick),
    .open_o  (open_q),
    .held_o  (held_q),
    .key_o   (key_q),
    .ahead_o (ahead_q)
  );

  assign slot_q  = key_q.slot;
  assign index_q = key_q.index;

  // entries composed
  logic [StatWidth-1:0] composed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      composed_q <= '0;
    end else if (cpl_compose) begin
      composed_q <= composed_q + 1'b1;
    end
  end

  // ring entry addresses, wherever the base was written
  logic desc_addr_right;
  logic cpl_addr_right;

  assign desc_addr_right = desc_addr == sq_base + (addr_t'(sq_head) << DescAlign);
  assign cpl_addr_right  = cpl_addr == cq_base + (addr_t'(cq_tail) << CplAlign);

  // Occupied slots run from the completion pointer to the allocation pointer, one entry is
  // composed while the completion write is busy, and the tracked job sits at its turn. These
  // make the order properties inductive.
  int unsigned in_use;
  int unsigned queue_start;
  logic slots_consistent;
  logic tracked_consistent;

  always_comb begin
    in_use = 0;
    for (int s = 0; s < Slots; s++) begin
      in_use += int'(slot_state[s] != SlotFree);
    end
    queue_start = (int'(cpl_slot) + int'(cpl_busy)) % Slots;
    slots_consistent = int'(open_q) + int'(cpl_busy) == in_use
        && int'(alloc_slot) == (int'(cpl_slot) + in_use) % Slots
        && (!cpl_busy || slot_state[cpl_slot] == SlotDone)
        && (!fetch_busy || alloc_free);
    for (int s = 0; s < Slots; s++) begin
      if ((s + Slots - int'(cpl_slot)) % Slots < in_use) begin
        slots_consistent &= slot_state[s] != SlotFree;
      end
    end
    tracked_consistent = int'(ahead_q) < int'(open_q)
        && int'(slot_q) == (queue_start + int'(ahead_q)) % Slots
        && slot_index[slot_q] == index_q;
  end

  // A started job's slot runs, flushes and is done before it is free, its context holds
  // until then, and it leaves its run state no earlier than SettleCycles after the start and
  // only while the read DMA's registered busy flag is low. The read DMA raises that flag in the cycle after the start while a walker
  // holds the slot, so its walkers see a held context.
  logic settled_q;
  job_ctx_array_t last_ctx_q;
  logic [Slots-1:0][2:0] last_state_q;
  logic [Slots-1:0] last_busy_q;
  logic [Slots-1:0][2:0] run_age_q;
  logic [Slots-1:0] slot_sequence;
  logic [Slots-1:0] ctx_held;
  logic [Slots-1:0] run_held;
  logic [Slots-1:0] start_consistent;

  always_ff @(posedge clk_i) begin
    last_ctx_q   <= job_ctx;
    last_state_q <= slot_state;
    last_busy_q  <= rd_busy;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_age_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (slot_state[s] != SlotRun) begin
          run_age_q[s] <= '0;
        end else if (run_age_q[s] != 3'(SettleCycles)) begin
          run_age_q[s] <= run_age_q[s] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      slot_sequence[s] = !settled_q
          || (last_state_q[s] != SlotRun || slot_state[s] inside {SlotRun, SlotFlush})
          && (last_state_q[s] != SlotFlush || slot_state[s] inside {SlotFlush, SlotDone})
          && (last_state_q[s] != SlotDone || slot_state[s] inside {SlotDone, SlotFree});
      ctx_held[s] = !settled_q || last_state_q[s] inside {SlotFree, SlotHeader}
          || slot_state[s] == SlotFree || job_ctx[s] == last_ctx_q[s];
      run_held[s] = !settled_q || last_state_q[s] != SlotRun || slot_state[s] == SlotRun
          || (int'(run_age_q[s]) == SettleCycles && !last_busy_q[s]);
      start_consistent[s] = (job_start.valid && job_start.slot == slot_t'(s))
          == (slot_state[s] == SlotRun && run_age_q[s] == '0)
          && (settled_q ? slot_state[s] == SlotRun || last_state_q[s] == SlotRun
                          || run_age_q[s] == '0
                        : slot_state[s] == SlotFree && run_age_q[s] == '0)
          && int'(run_age_q[s]) <= SettleCycles
          && (slot_state[s] != SlotRun || int'(slot_timer[s]) + int'(run_age_q[s]) == SettleCycles);
    end
  end

  lup_reset_props u_reset (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .settled_o(settled_q)
  );

`ifdef FORMAL
  // pick stays undriven, so the proof chooses the tracked job freely

  // descriptor and completion responses answer a request
  always_comb begin
    if (rst_ni) begin
      if (desc_rsp_valid_i) begin
        assume (fetch_wait);
      end
      if (cpl_rsp_valid_i) begin
        assume (cpl_wait);
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
`ifdef PROVE_ORDER
      // a slot is allocated only while it is free
      if (allocate) begin
        assert (alloc_free);
      end

      // jobs complete in allocation order, each with its own slot and descriptor index
      assert (open_q <= open_t'(Slots));
      assert (slots_consistent);
      if (held_q) begin
        assert (tracked_consistent);
      end
      if (cpl_compose && held_q && ahead_q == '0) begin
        assert (cpl_slot == slot_q && cpl_index == index_q);
      end
`endif
`ifdef PROVE_HOLD
      // contexts held, slots kept in their run state while the read DMA is busy
      assert (slot_sequence == '1);
      assert (ctx_held == '1);
      assert (run_held == '1);
`ifndef PROPERTIES_ONLY
      if (allocate) begin
        assert (alloc_free);
      end
      assert (open_q <= open_t'(Slots));
      assert (slots_consistent);
      assert (start_consistent == '1);
`endif
`endif
`ifdef PROVE_SEQUENCE
      // completion entries are numbered 0, 1, 2 and so on
      assert (sequence_number == composed_q);

      // a settled ring address is the base plus the index, on a base aligned to the entry
      assert (sq_base[DescAlign-1:0] == '0 && cq_base[CplAlign-1:0] == '0);
      if (desc_addr_settled) begin
        assert (desc_addr_right);
      end
      if (cpl_addr_settled) begin
        assert (cpl_addr_right);
      end
`endif
    end
  end

`else
  // a different job is tracked every other allocation in the simulator
  logic pick_q;
  int unsigned checked = 0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q <= 1'b0;
    end else begin
      pick_q <= pick_q ^ allocate;
    end
  end

  // counted across resets, for the report at the end
  always @(posedge clk_i) begin
    if (rst_ni && cpl_compose && held_q && ahead_q == '0) begin
      checked <= checked + 1;
    end
  end

  assign pick = pick_q;

  final begin
    $display("job engine properties: %0d completions checked against their allocation", checked);
    if (checked == 0) begin
      $error("no tracked job completed");
    end
  end

  // verilog_format: off
  alloc_free_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    allocate |-> alloc_free);

  sequence_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    sequence_number == composed_q);

  bases_aligned_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    sq_base[DescAlign-1:0] == '0 && cq_base[CplAlign-1:0] == '0);

  desc_addr_right_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_addr_settled |-> desc_addr_right);

  cpl_addr_right_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_addr_settled |-> cpl_addr_right);

  open_bounded_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    open_q <= open_t'(Slots));

  slots_consistent_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    slots_consistent);

  tracked_consistent_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    held_q |-> tracked_consistent);

  in_order_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_compose && held_q && ahead_q == '0 |-> cpl_slot == slot_q && cpl_index == index_q);

  slot_sequence_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot_sequence == '1);

  ctx_held_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctx_held == '1);

  run_held_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    run_held == '1);

  start_consistent_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_consistent == '1);

  // the bench must keep the assumptions of the proof
  desc_rsp_expected_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_rsp_valid_i |-> fetch_wait);

  cpl_rsp_expected_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_rsp_valid_i |-> cpl_wait);
  // verilog_format: on
`endif

endmodule
