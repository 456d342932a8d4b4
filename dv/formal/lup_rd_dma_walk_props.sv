module lup_rd_dma_walk_props
  import lup_pkg::*;
#(
  parameter bit WithH = 1'b0
) (
  input logic                          clk_i,
  input logic                          rst_ni,
  input job_ctx_array_t                job_ctx_i,
  input job_start_t                    job_start_i,
  input logic           [   Slots-1:0] kill_i,
  input logic                          out_valid_o,
  input seg_kind_e                     out_kind,
  input slot_t                         out_slot,
  input group_t                        out_group,
  input logic           [SymWidth-1:0] out_index,
  input logic           [         2:0] walk_state,
  input slot_t                         walk_slot,
  input group_t                        walk_group,
  input logic           [SymWidth-1:0] walk_sym,
  input logic           [   Slots-1:0] walk_started
);

  // walker states of the design: idle, data and end are the only ones without H
  localparam logic [2:0] StateIdle = 3'd0;
  localparam logic [2:0] StateData = 3'd5;
  localparam logic [2:0] StateEnd = 3'd6;

  if (WithH) begin : g_with_h
    $error("lup_rd_dma_walk_props: only the walker of the matrix-port build, which reads Y only");
  end

  // per slot: no Y segment walked yet, the last one walked, a kill seen and the end marker
  logic [Slots-1:0] first_q;
  logic [Slots-1:0] killed_q;
  logic [Slots-1:0] ended_q;
  group_t [Slots-1:0] last_group_q;
  logic [Slots-1:0][SymWidth-1:0] last_sym_q;
  job_ctx_array_t ctx_q;
  logic y_walked;
  logic eoj_walked;

  assign y_walked   = out_valid_o && out_kind == SegY;
  assign eoj_walked = out_valid_o && out_kind == SegEoj;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q  <= '0;
      killed_q <= '0;
      ended_q  <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (job_start_i.valid && job_start_i.slot == slot_t'(s)) begin
          first_q[s]  <= 1'b1;
          killed_q[s] <= 1'b0;
          ended_q[s]  <= 1'b0;
        end else begin
          if (kill_i[s]) begin
            killed_q[s] <= 1'b1;
          end
          if (y_walked && out_slot == slot_t'(s)) begin
            first_q[s] <= 1'b0;
          end
          if (eoj_walked && out_slot == slot_t'(s)) begin
            ended_q[s] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    ctx_q <= job_ctx_i;
    if (y_walked) begin
      last_group_q[out_slot] <= out_group;
      last_sym_q[out_slot]   <= out_index;
    end
  end

  // the next Y segment after the last one: the next symbol, or symbol 0 of the next group
  function automatic logic follows(logic first, group_t last_group, logic [SymWidth-1:0] last_sym,
                                   job_ctx_t ctx, group_t group, logic [SymWidth-1:0] sym);
    logic in_range;
    in_range = group < ctx.groups && sym < ctx.nsym;
    if (first) begin
      return in_range && group == '0 && sym == '0;
    end else if (last_sym == ctx.nsym - 1'b1) begin
      return in_range && group == last_group + 1'b1 && sym == '0;
    end else begin
      return in_range && group == last_group && sym == last_sym + 1'b1;
    end
  endfunction

  // the end marker of a job that was not killed comes right after its last Y segment
  function automatic logic complete(logic first, group_t last_group, logic [SymWidth-1:0] last_sym,
                                    job_ctx_t ctx);
    return !first && last_group == ctx.groups - 1'b1 && last_sym == ctx.nsym - 1'b1;
  endfunction

  logic y_in_order;
  logic eoj_in_order;
  logic walker_consistent;
  logic ctx_held;

  assign y_in_order = !ended_q[out_slot] && follows(
      first_q[out_slot],
      last_group_q[out_slot],
      last_sym_q[out_slot],
      job_ctx_i[out_slot],
      out_group,
      out_index
  );

  assign eoj_in_order = !ended_q[out_slot] && (killed_q[out_slot] || complete(
      first_q[out_slot], last_group_q[out_slot], last_sym_q[out_slot], job_ctx_i[out_slot]
  ));

  always_comb begin
    walker_consistent = walk_state inside {StateIdle, StateData, StateEnd};
    if (walk_state != StateIdle) begin
      walker_consistent &= walk_started[walk_slot] && !ended_q[walk_slot];
    end
    if (walk_state == StateData) begin
      walker_consistent &= follows(
          first_q[walk_slot],
          last_group_q[walk_slot],
          last_sym_q[walk_slot],
          job_ctx_i[walk_slot],
          walk_group,
          walk_sym
      );
    end
    if (walk_state == StateEnd) begin
      walker_consistent &= killed_q[walk_slot] || complete(
          first_q[walk_slot], last_group_q[walk_slot], last_sym_q[walk_slot], job_ctx_i[walk_slot]);
    end
    for (int s = 0; s < Slots; s++) begin
      if (walk_started[s] && (walk_state == StateIdle || walk_slot != slot_t'(s))) begin
        walker_consistent &= first_q[s] && !ended_q[s];
      end
    end

    ctx_held = 1'b1;
    for (int s = 0; s < Slots; s++) begin
      if (walk_started[s]) begin
        ctx_held &= job_ctx_i[s] == ctx_q[s];
      end
    end
  end

  function automatic logic ctx_in_range(job_ctx_t ctx);
    return ctx.groups != '0 && ctx.nsym != '0 && ctx.users != '0
        && ctx.users <= ctx.columns && ctx.columns <= UserCntWidth'(Users);
  endfunction

`ifdef FORMAL
  logic init_q = 1'b1;
  logic settled_q = 1'b0;

  always @(posedge clk_i) begin
    init_q    <= 1'b0;
    settled_q <= rst_ni;
  end

  // the engine starts only an idle slot with a context in range and holds it while the
  // slot is walked
  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      for (int s = 0; s < Slots; s++) begin
        assume (ctx_in_range(job_ctx_i[s]));
      end
      if (settled_q) begin
        assume (ctx_held);
      end
      if (job_start_i.valid) begin
        assume (!walk_started[job_start_i.slot]);
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      // Y segments in group and symbol order, the end marker after the last of them
      assert (!out_valid_o || out_kind inside {SegY, SegEoj});
      if (y_walked) begin
        assert (y_in_order);
      end
      if (eoj_walked) begin
        assert (eoj_in_order);
      end
      assert (walker_consistent);
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (eoj_walked && !killed_q[out_slot] && last_group_q[out_slot] != '0);
      cover (y_walked && !first_q[out_slot] && out_group != last_group_q[out_slot]);
    end
  end
`else
  logic settled_q;
  int unsigned steps_checked = 0;
  int unsigned ends_checked = 0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && y_walked && !first_q[out_slot]) begin
      steps_checked <= steps_checked + 1;
    end
    if (rst_ni && eoj_walked && !killed_q[out_slot]) begin
      ends_checked <= ends_checked + 1;
    end
  end

  final begin
    $display("Y walk properties: %0d walk steps and %0d complete jobs checked", steps_checked,
             ends_checked);
    if (steps_checked == 0 || ends_checked == 0) begin
      $error("no Y walk step or no complete job reached");
    end
  end

  // verilog_format: off
  ywalk_kind_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o |-> out_kind inside {SegY, SegEoj});

  ywalk_in_order_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    y_walked |-> y_in_order);

  eoj_after_last_y_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    eoj_walked |-> eoj_in_order);

  ywalker_consistent_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    walker_consistent);

  // the bench must keep the assumptions of the proof
  yctx_held_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    settled_q |-> ctx_held);
  // verilog_format: on
`endif

endmodule
