module lup_wr_dma_l16
  import lup_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,
  output axi_wr_req_t                axi_wr_req_o,
  input  axi_wr_rsp_t                axi_wr_rsp_i,
  input  job_ctx_array_t             job_ctx_i,
  input  job_start_t                 job_start_i,
  input  logic           [Slots-1:0] kill_i,
  input  logic                       chunk_valid_i,
  output logic                       chunk_ready_o,
  input  chunk_t                     chunk_i,
  input  logic                       cpl_req_valid_i,
  output logic                       cpl_req_ready_o,
  input  cpl_req_t                   cpl_req_i,
  output logic                       cpl_rsp_valid_o,
  output logic                       cpl_rsp_err_o,
  input  logic                       cpl_hold_i,
  output logic           [Slots-1:0] eoj_o,
  output logic           [Slots-1:0] idle_o,
  output logic           [Slots-1:0] err_o,
  output logic                       act_o
);

  lup_wr_dma #(
    .Cfg(CfgL16)
  ) u_wr_dma (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .axi_wr_req_o   (axi_wr_req_o),
    .axi_wr_rsp_i   (axi_wr_rsp_i),
    .job_ctx_i      (job_ctx_i),
    .job_start_i    (job_start_i),
    .kill_i         (kill_i),
    .chunk_valid_i  (chunk_valid_i),
    .chunk_ready_o  (chunk_ready_o),
    .chunk_i        (chunk_i),
    .cpl_req_valid_i(cpl_req_valid_i),
    .cpl_req_ready_o(cpl_req_ready_o),
    .cpl_req_i      (cpl_req_i),
    .cpl_rsp_valid_o(cpl_rsp_valid_o),
    .cpl_rsp_err_o  (cpl_rsp_err_o),
    .cpl_hold_i     (cpl_hold_i),
    .eoj_o          (eoj_o),
    .idle_o         (idle_o),
    .err_o          (err_o),
    .act_o          (act_o)
  );

endmodule
