// Both builds, held in reset and stopped at once. Its coverage file lists every
// point of the RTL that the builds elaborate, including units that no test
// reaches yet, and the report counts them as missed.
module lup_cover_universe;

  import lup_pkg::*;

  logic clk;
  logic rst_n;
  apb_req_t apb_req;
  axi_rd_rsp_t axi_rd_rsp;
  axi_wr_rsp_t axi_wr_rsp;

  apb_rsp_t [1:0] apb_rsp;
  axi_rd_req_t [1:0] axi_rd_req;
  axi_wr_req_t [1:0] axi_wr_req;
  logic [1:0] irq;

  assign clk = 1'b0;
  assign rst_n = 1'b0;
  assign apb_req = '0;
  assign axi_rd_rsp = '0;
  assign axi_wr_rsp = '0;

  lup_fr2 u_fr2 (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .apb_req_i   (apb_req),
    .apb_rsp_o   (apb_rsp[0]),
    .axi_rd_req_o(axi_rd_req[0]),
    .axi_rd_rsp_i(axi_rd_rsp),
    .axi_wr_req_o(axi_wr_req[0]),
    .axi_wr_rsp_i(axi_wr_rsp),
    .irq_o       (irq[0])
  );

  lup_fr1 u_fr1 (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .apb_req_i   (apb_req),
    .apb_rsp_o   (apb_rsp[1]),
    .axi_rd_req_o(axi_rd_req[1]),
    .axi_rd_rsp_i(axi_rd_rsp),
    .axi_wr_req_o(axi_wr_req[1]),
    .axi_wr_rsp_i(axi_wr_rsp),
    .irq_o       (irq[1])
  );

  initial $finish;

endmodule
