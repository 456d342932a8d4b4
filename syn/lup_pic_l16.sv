module lup_pic_l16
  import lup_pkg::*;
(
  input  logic           clk_i,
  input  logic           rst_ni,
  input  job_ctx_array_t job_ctx_i,
  input  prior_beat_t    prior_i,
  input  ipu_soft_t      soft_i,
  input  eq_out_t        eq_i,
  output pic_out_t       pic_o
);

  lup_pic #(
    .Cfg(CfgL16)
  ) u_pic (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .job_ctx_i(job_ctx_i),
    .prior_i  (prior_i),
    .soft_i   (soft_i),
    .eq_i     (eq_i),
    .pic_o    (pic_o)
  );

endmodule
