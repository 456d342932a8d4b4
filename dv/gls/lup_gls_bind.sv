bind tb lup_gls_check u_gls_check (
  .clk_i       (clk),
  .rst_ni      (rst_n),
  .apb_rsp_i   (apb_rsp),
  .axi_rd_req_i(rd_req),
  .axi_wr_req_i(wr_req),
  .irq_i       (irq)
);
