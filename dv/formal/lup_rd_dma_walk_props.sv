module lup_rd_dma_walk_props
  import lup_pkg::*;
(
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
  input set_t                          out_set,
  input logic           [         1:0] walk_state,
  input slot_t                         walk_slot,
  input group_t                        walk_group,
  input logic           [SymWidth-1:0] walk_sym,
  input set_t                          walk_set,
  input logic           [   Slots-1:0] walk_started
);

  // walker states of the design
  localparam logic [1:0] StateIdle = 2'd0;
  localparam logic [1:0] StateData = 2'd1;
  localparam logic [1:0] StateEnd = 2'd2;

  logic settled_q;
  logic [Slots-1:0] kill_q;

  lup_reset_props u_reset (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .settled_o(settled_q)
  );

  lup_rd_dma_job_props #(
    .HoldCtx(1'b1),
    .WithH  (1'b0)
  ) u_job (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .settled_i  (settled_q),
    .job_ctx_i  (job_ctx_i),
    .job_start_i(job_start_i),
    .kill_i     (kill_i),
    .started_i  (walk_started),
    .last_kill_o(kill_q)
  );

  // per slot: no Y segment walked yet, the last one walked, a kill seen and the end marker
  logic [Slots-1:0] first_q;
  logic [Slots-1:0] killed_q;
  logic [Slots-1:0] ended_q;
  group_t [Slots-1:0] last_group_q;
  logic [Slots-1:0][SymWidth-1:0] last_sym_q;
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

  // the channel set of a symbol: the set starts at or below it, less one
  function automatic set_t set_of(job_ctx_t ctx, logic [SymWidth-1:0] sym);
    return set_t'($countones(ctx.set_starts & MaxSymbols'((2 << sym) - 1)) - 1);
  endfunction

  logic y_in_order;
  logic y_set_ok;
  logic eoj_in_order;
  logic walker_consistent;

  assign y_set_ok = out_set == set_of(job_ctx_i[out_slot], out_index);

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
      walker_consistent &= walk_set == set_of(job_ctx_i[walk_slot], walk_sym);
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
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      // Y segments in group and symbol order, the end marker after the last of them
      assert (!out_valid_o || out_kind inside {SegY, SegEoj});
      if (y_walked) begin
        assert (y_in_order);
        assert (y_set_ok);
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
      cover (y_walked && out_set != '0 && out_group != '0);
    end
  end
`else
  int unsigned steps_checked = 0;
  int unsigned ends_checked = 0;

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

    ywalk_set_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      y_walked |-> y_set_ok);

    eoj_after_last_y_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      eoj_walked |-> eoj_in_order);

    ywalker_consistent_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      walker_consistent);
    // verilog_format: on
`endif

endmodule
