module lup_bpu_l16
  import lup_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  job_ctx_array_t             job_ctx_i,
  input  lane_beat_t                 lane_i,
  input  mx_beat_t                   mx_i,
  input  logic                       w_free_i,
  output bpu_out_t                   out_o,
  output logic                       done_o,
  output logic           [Slots-1:0] busy_o,
  output stat_inc_t                  stat_o
);

  lup_bpu #(
    .Cfg  (CfgL16),
    .Index(0)
  ) u_bpu (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .job_ctx_i(job_ctx_i),
    .lane_i   (lane_i),
    .mx_i     (mx_i),
    .w_free_i (w_free_i),
    .out_o    (out_o),
    .done_o   (done_o),
    .busy_o   (busy_o),
    .stat_o   (stat_o)
  );

endmodule
