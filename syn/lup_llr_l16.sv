module lup_llr_l16
  import lup_pkg::*;
(
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  job_ctx_array_t                    job_ctx_i,
  input  eq_out_t                           in_i,
  input  pic_out_t                          pic_i,
  output logic                              chunk_valid_o,
  input  logic                              chunk_ready_i,
  output chunk_t                            chunk_o,
  output logic                              credit_valid_o,
  output logic           [UserCntWidth-1:0] credit_entries_o,
  output stat_inc_t                         stat_o
);

  lup_llr #(
    .Cfg(CfgL16)
  ) u_llr (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .job_ctx_i       (job_ctx_i),
    .in_i            (in_i),
    .pic_i           (pic_i),
    .chunk_valid_o   (chunk_valid_o),
    .chunk_ready_i   (chunk_ready_i),
    .chunk_o         (chunk_o),
    .credit_valid_o  (credit_valid_o),
    .credit_entries_o(credit_entries_o),
    .stat_o          (stat_o)
  );

endmodule
