module lup_l16
  import lup_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,
  input  apb_req_t    apb_req_i,
  output apb_rsp_t    apb_rsp_o,
  output axi_rd_req_t axi_rd_req_o,
  input  axi_rd_rsp_t axi_rd_rsp_i,
  output axi_wr_req_t axi_wr_req_o,
  input  axi_wr_rsp_t axi_wr_rsp_i,
  output logic        irq_o
);

  lup_top #(
    .Cfg(CfgL16)
  ) u_top (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .apb_req_i   (apb_req_i),
    .apb_rsp_o   (apb_rsp_o),
    .axi_rd_req_o(axi_rd_req_o),
    .axi_rd_rsp_i(axi_rd_rsp_i),
    .axi_wr_req_o(axi_wr_req_o),
    .axi_wr_rsp_i(axi_wr_rsp_i),
    .irq_o       (irq_o)
  );

  // the build defines of the file list
  if (Users != 16 || WrDataWidth != 512) begin : g_bad_build
    $error("lup_l16: built with %0d users and %0d-bit write data", Users, WrDataWidth);
  end

endmodule
