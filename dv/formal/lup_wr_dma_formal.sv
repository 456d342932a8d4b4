module lup_wr_dma_formal
  import lup_pkg::*;
#(
  parameter int unsigned Outstanding = 4
) (
  input logic                       clk_i,
  input logic                       rst_ni,
  input axi_wr_rsp_t                axi_wr_rsp_i,
  input job_ctx_array_t             job_ctx_i,
  input job_start_t                 job_start_i,
  input logic           [Slots-1:0] kill_i,
  input logic                       chunk_valid_i,
  input chunk_t                     chunk_i,
  input logic                       cpl_req_valid_i,
  input cpl_req_t                   cpl_req_i,
  input logic                       cpl_hold_i
);

  function automatic cfg_t formal_cfg();
    cfg_t cfg;
    cfg = CfgFr2;
    cfg.wr_outstanding = 8'(Outstanding);
    return cfg;
  endfunction

  localparam cfg_t Cfg = formal_cfg();

  axi_wr_req_t axi_wr_req;
  logic chunk_ready;
  logic cpl_req_ready;
  logic cpl_rsp_valid;
  logic cpl_rsp_err;
  logic [Slots-1:0] eoj;
  logic [Slots-1:0] idle;
  logic [Slots-1:0] err;
  logic act;

  lup_wr_dma #(
    .Cfg(Cfg)
  ) u_dma (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .axi_wr_req_o   (axi_wr_req),
    .axi_wr_rsp_i   (axi_wr_rsp_i),
    .job_ctx_i      (job_ctx_i),
    .job_start_i    (job_start_i),
    .kill_i         (kill_i),
    .chunk_valid_i  (chunk_valid_i),
    .chunk_ready_o  (chunk_ready),
    .chunk_i        (chunk_i),
    .cpl_req_valid_i(cpl_req_valid_i),
    .cpl_req_ready_o(cpl_req_ready),
    .cpl_req_i      (cpl_req_i),
    .cpl_rsp_valid_o(cpl_rsp_valid),
    .cpl_rsp_err_o  (cpl_rsp_err),
    .cpl_hold_i     (cpl_hold_i),
    .eoj_o          (eoj),
    .idle_o         (idle),
    .err_o          (err),
    .act_o          (act)
  );

endmodule
