bind lup_lane_feeder_hseq lup_lane_feeder_hseq_props #(
  .QueueDepth(SegQueueDepth),
  .BeatsWidth(BeatsWidth)
) u_props (
  .clk_i           (clk_i),
  .rst_ni          (rst_ni),
  .seg_valid_i     (seg_valid_i),
  .seg_ready_o     (seg_ready_o),
  .seg_i           (seg_i),
  .bpu_done_i      (bpu_done_i),
  .load_done_i     (load_done_i),
  .load_done_word_i(load_done_word_i),
  .free_valid_o    (free_valid_o),
  .free_words_o    (free_words_o),
  .issue           (issue),
  .issue_targets   (nxt_targets),
  .design_busy     (unit_busy_q),
  .nxt_valid       (nxt_valid_q),
  .nxt_loading     (nxt_loading_q),
  .nxt_beats       (nxt_q.beats),
  .cur_valid       (cur_valid_q),
  .cur_count       (cur_count_q),
  .cur_loading     (cur_loading_q),
  .cur_beats       (cur_q.beats),
  .queue_mem       (u_seg_queue.mem_q),
  .queue_rd_ptr    (u_seg_queue.rd_ptr_q),
  .queue_wr_ptr    (u_seg_queue.wr_ptr_q),
  .queue_count     (queue_count)
);
