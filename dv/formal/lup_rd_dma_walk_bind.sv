bind lup_rd_dma_walk lup_rd_dma_walk_props u_props (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .job_ctx_i   (job_ctx_i),
  .job_start_i (job_start_i),
  .kill_i      (kill_i),
  .out_valid_o (out_valid_o),
  .out_kind    (cand_kind),
  .out_slot    (cur_slot_q),
  .out_group   (group_q),
  .out_index   (out_o.index),
  .out_set     (set_q),
  .walk_state  (state_q),
  .walk_slot   (cur_slot_q),
  .walk_group  (group_q),
  .walk_sym    (sym_q),
  .walk_set    (set_q),
  .walk_started(started_q)
);
