bind lup_lane_feeder_hseq lup_lane_feeder_hring_props #(
  .QueueDepth(SegQueueDepth),
  .BeatsWidth(BeatsWidth),
  .SegWords  ((LanePath ? 4 : 2) * lup_pkg::Users)
) u_hring_props (
  .clk_i           (clk_i),
  .rst_ni          (rst_ni),
  .seg_valid_i     (seg_valid_i),
  .seg_ready_o     (seg_ready_o),
  .seg_i           (seg_i),
  .load_done_i     (load_done_i),
  .load_done_word_i(load_done_word_i),
  .free_valid_o    (free_valid_o),
  .free_words_o    (free_words_o),
  .nxt_valid       (nxt_valid_q),
  .nxt_loading     (nxt_loading_q),
  .nxt_base        (nxt_q.base),
  .nxt_beats       (nxt_q.beats),
  .cur_loading     (cur_loading_q),
  .cur_base        (cur_q.base),
  .cur_beats       (cur_q.beats),
  .queue_mem       (u_seg_queue.mem_q),
  .queue_rd_ptr    (u_seg_queue.rd_ptr_q),
  .queue_wr_ptr    (u_seg_queue.wr_ptr_q),
  .queue_count     (queue_count)
);
