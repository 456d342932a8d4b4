module lup_rd_dma_job_props
  import lup_pkg::*;
#(
  parameter bit HoldCtx = 1'b1,
  parameter bit WithH   = 1'b0
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       settled_i,
  input  job_ctx_array_t             job_ctx_i,
  input  job_start_t                 job_start_i,
  input  logic           [Slots-1:0] kill_i,
  input  logic           [Slots-1:0] started_i,
  output logic           [Slots-1:0] last_kill_o
);

  // The job engine starts only an idle slot with a context in range, and with HoldCtx it holds
  // the context while the walker holds the slot.
  job_ctx_array_t ctx_q;
  logic ctx_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_kill_o <= '0;
    end else begin
      last_kill_o <= kill_i;
    end
  end

  always_ff @(posedge clk_i) begin
    ctx_q <= job_ctx_i;
  end

  always_comb begin
    ctx_held = 1'b1;
    for (int s = 0; s < Slots; s++) begin
      if (started_i[s]) begin
        ctx_held &= job_ctx_i[s] == ctx_q[s];
      end
    end
  end

  // With H the last group's lane mask marks 4, 8, 12 or 16 lanes. Set 0 starts at symbol 0,
  // every start lies below the symbol count, and the set count is the number of starts.
  function automatic logic ctx_in_range(job_ctx_t ctx);
    return ctx.groups != '0 && ctx.nsym != '0 && ctx.users != '0
        && ctx.users <= ctx.columns && ctx.columns <= UserCntWidth'(Users)
        && ctx.set_starts[0] && (16'(ctx.set_starts) >> ctx.nsym) == '0
        && 32'(ctx.sets) == $countones(ctx.set_starts) &&
        (!WithH || ctx.last_mask inside {16'h000f, 16'h00ff, 16'h0fff, 16'hffff});
  endfunction

`ifdef FORMAL
  // in range at all times, which the bench checks at each start
  always_comb begin
    if (rst_ni) begin
      for (int s = 0; s < Slots; s++) begin
        assume (ctx_in_range(job_ctx_i[s]));
      end
      if (HoldCtx && settled_i) begin
        assume (ctx_held);
      end
      if (job_start_i.valid) begin
        assume (!started_i[job_start_i.slot]);
      end
    end
  end
`else
  // verilog_format: off
  // the bench must keep the assumptions of the proof
  start_idle_slot_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_start_i.valid |-> !started_i[job_start_i.slot]
    && ctx_in_range(job_ctx_i[job_start_i.slot]));

  if (HoldCtx) begin : g_hold
    ctx_held_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      settled_i |-> ctx_held);
  end
  // verilog_format: on
`endif

endmodule
