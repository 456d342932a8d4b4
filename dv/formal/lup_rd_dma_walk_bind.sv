bind lup_rd_dma_walk lup_rd_dma_walk_props #(
  .WithH(WithH)
) u_props (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .job_ctx_i   (job_ctx_i),
  .job_start_i (job_start_i),
  .kill_i      (kill_i),
  .out_valid_o (out_valid_o),
  .out_kind    (cand_kind),
  .out_slot    (cand_slot),
  .out_group   (cand_group),
  .out_index   (out_o.index),
  .out_addr    (cand_addr),
  .out_beats   (cand_beats),
  .walk_state  (state_q),
  .walk_slot   (cur_slot_q),
  .walk_group  (group_q),
  .walk_sym    (sym_q),
  .walk_h_index(h_index_q),
  .walk_started(started_q),
  .walk_h0_done(h0_done_q),
  .walk_h_ptr  (h_ptr_q)
);
