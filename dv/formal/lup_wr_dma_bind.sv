bind lup_wr_dma lup_wr_dma_props #(
  .MaxOutstanding(MaxOutstanding)
) u_props (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .axi_wr_req_o   (axi_wr_req_o),
  .axi_wr_rsp_i   (axi_wr_rsp_i),
  .chunk_valid_i  (chunk_valid_i),
  .chunk_ready_o  (chunk_ready_o),
  .chunk_i        (chunk_i),
  .cpl_req_valid_i(cpl_req_valid_i),
  .cpl_req_ready_o(cpl_req_ready_o),
  .cpl_req_i      (cpl_req_i),
  .aw_load        (aw_load),
  .info_in        (info_in),
  .b_valid_q      (b_valid_q),
  .info_out_valid (info_out_valid),
  .info_out       (info_out),
  .info_count     (info_count),
  .out_q          (out_q),
  .info_mem       (u_info_fifo.mem_q),
  .info_rd_ptr    (u_info_fifo.rd_ptr_q),
  .info_wr_ptr    (u_info_fifo.wr_ptr_q),
  .info_in_ready  (info_in_ready),
  .aw_out_valid   (aw_out_valid),
  .aw_in_ready    (aw_in_ready),
  .aw_skid_valid  (u_aw_skid.skid_valid_q)
);
