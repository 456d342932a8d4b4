module lup_eq_tag_as_is
  import lup_pkg::*;
(
  input  logic           clk_i,
  input  job_ctx_array_t job_ctx_i,
  input  ipu_out_t       in_i,
  input  frame_tag_t     idle_tag_i,
  output eq_out_t        out_o,
  output stat_inc_t      stat_o
);

  logic unused_idle_tag;
  assign unused_idle_tag = ^idle_tag_i;

  lup_eq #(
    .Cfg(CfgL16)
  ) u_eq (
    .clk_i    (clk_i),
    .rst_ni   (1'b1),
    .job_ctx_i(job_ctx_i),
    .in_i     (in_i),
    .out_o    (out_o),
    .stat_o   (stat_o)
  );

endmodule

module lup_eq_tag_idle
  import lup_pkg::*;
(
  input  logic           clk_i,
  input  job_ctx_array_t job_ctx_i,
  input  ipu_out_t       in_i,
  input  frame_tag_t     idle_tag_i,
  output eq_out_t        out_o,
  output stat_inc_t      stat_o
);

  ipu_out_t in_idle;

  // any tag while valid is low
  always_comb begin
    in_idle = in_i;
    if (!in_i.valid) begin
      in_idle.tag = idle_tag_i;
    end
  end

  // Reset is held off in both copies. The proof cuts every register and starts from any
  // shared state, which includes the reset state, and a reset loads the same constants in both.
  lup_eq #(
    .Cfg(CfgL16)
  ) u_eq (
    .clk_i    (clk_i),
    .rst_ni   (1'b1),
    .job_ctx_i(job_ctx_i),
    .in_i     (in_idle),
    .out_o    (out_o),
    .stat_o   (stat_o)
  );

endmodule
