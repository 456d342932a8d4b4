bind lup_lane_feeder_seq lup_lane_feeder_props #(
  .CreditWidth(CreditWidth),
  .CreditStart(Cfg.llr_queue_entries),
  .QueueDepth (SegQueueDepth)
) u_props (
  .clk_i             (clk_i),
  .rst_ni            (rst_ni),
  .seg_valid_i       (seg_valid_i),
  .seg_ready_o       (seg_ready_o),
  .seg_i             (seg_i),
  .llr_credit_valid_i(llr_credit_valid_i),
  .llr_credit_i      (llr_credit_i),
  .beat_valid_o      (beat_valid_o),
  .beat_sof_o        (beat_sof_o),
  .beat_tag_o        (beat_tag_o),
  .credit_q          (credit_q),
  .credit_take       (credit_take),
  .nxt_valid         (nxt_valid_q),
  .nxt_kind          (nxt_q.kind),
  .nxt_tag           (nxt_q.tag),
  .queue_mem         (u_seg_queue.mem_q),
  .queue_rd_ptr      (u_seg_queue.rd_ptr_q),
  .queue_wr_ptr      (u_seg_queue.wr_ptr_q),
  .queue_count       (queue_count)
);
