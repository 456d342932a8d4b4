module lup_lane_feeder
  import lup_pkg::*;
#(
  parameter cfg_t Cfg = CfgFr2
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  job_ctx_array_t                    job_ctx_i,
  input  job_start_t                        job_start_i,
  input  logic           [       Slots-1:0] kill_i,
  input  logic                              stg_wr_valid_i,
  input  logic           [StgAddrWidth-1:0] stg_wr_addr_i,
  input  logic           [ RdDataWidth-1:0] stg_wr_data_i,
  input  logic                              stg_wr_ring_i,
  output logic                              stg_free_valid_o,
  output logic           [  StgAddrWidth:0] stg_free_words_o,
  output logic                              hstg_free_valid_o,
  output logic           [ HStgAddrWidth:0] hstg_free_words_o,
  input  logic                              seg_valid_i,
  output logic                              seg_ready_o,
  input  seg_t                              seg_i,
  input  logic                              hseg_valid_i,
  output logic                              hseg_ready_o,
  input  seg_t                              hseg_i,
  input  logic           [        Bpus-1:0] bpu_done_i,
  input  bpu_halves_t    [        Bpus-1:0] half_ready_i,
  input  logic                              llr_credit_valid_i,
  input  logic           [UserCntWidth-1:0] llr_credit_i,
  output lane_beat_t                        lane_o,
  output mx_beat_t                          mx_o,
  output logic           [       Slots-1:0] busy_o,
  output logic                              act_o
);

  localparam int unsigned StagingBanks = 4;
  localparam int unsigned SegQueueDepth = 4;

  // load engine
  logic                           load_start;
  logic                           load_word;
  frame_kind_e                    load_kind;
  logic        [StgAddrWidth-1:0] load_base;
  logic        [UserCntWidth-1:0] load_users;
  lane_mask_t                     load_mask;
  logic                           load_busy;
  logic                           load_done;
  logic                           load_done_word;

  // staging read port
  logic                           rd_valid;
  logic        [StgAddrWidth-1:0] rd_addr;
  logic                           rd_data_valid;
  logic        [ RdDataWidth-1:0] rd_data;

  // turn buffer
  logic                           turn_valid;
  logic        [LaneIdxWidth-1:0] turn_lane;
  logic                           turn_word;
  lane_vec_t                      turn_data;

  // read-out beat
  logic                           beat_valid;
  logic                           beat_sof;
  logic                           beat_eof;
  logic        [ AntIdxWidth-1:0] beat_index;
  frame_tag_t                     beat_tag;
  logic                           beat_eoj;
  slot_t                          beat_eoj_slot;

  // output register
  lane_beat_t                     lane_q;
  lane_vec_t                      lane_data_q;

  lup_lane_feeder_seq #(
    .Cfg          (Cfg),
    .SegQueueDepth(SegQueueDepth)
  ) u_seq (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .job_ctx_i         (job_ctx_i),
    .job_start_i       (job_start_i),
    .kill_i            (kill_i),
    .seg_valid_i       (seg_valid_i),
    .seg_ready_o       (seg_ready_o),
    .seg_i             (seg_i),
    .bpu_done_i        (bpu_done_i),
    .half_ready_i      (half_ready_i),
    .llr_credit_valid_i(llr_credit_valid_i),
    .llr_credit_i      (llr_credit_i),
    .load_start_o      (load_start),
    .load_word_o       (load_word),
    .load_kind_o       (load_kind),
    .load_base_o       (load_base),
    .load_users_o      (load_users),
    .load_mask_o       (load_mask),
    .load_busy_i       (load_busy),
    .load_done_i       (load_done),
    .load_done_word_i  (load_done_word),
    .beat_valid_o      (beat_valid),
    .beat_sof_o        (beat_sof),
    .beat_eof_o        (beat_eof),
    .beat_index_o      (beat_index),
    .beat_tag_o        (beat_tag),
    .beat_eoj_o        (beat_eoj),
    .beat_eoj_slot_o   (beat_eoj_slot),
    .free_valid_o      (stg_free_valid_o),
    .free_words_o      (stg_free_words_o),
    .busy_o            (busy_o),
    .act_o             (act_o)
  );

  lup_lane_feeder_load u_load (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .start_i      (load_start),
    .start_word_i (load_word),
    .start_kind_i (load_kind),
    .start_base_i (load_base),
    .start_users_i(load_users),
    .start_mask_i (load_mask),
    .busy_o       (load_busy),
    .rd_valid_o   (rd_valid),
    .rd_addr_o    (rd_addr),
    .rd_valid_i   (rd_data_valid),
    .turn_valid_o (turn_valid),
    .turn_lane_o  (turn_lane),
    .turn_word_o  (turn_word),
    .done_o       (load_done),
    .done_word_o  (load_done_word)
  );

  lup_lane_feeder_staging #(
    .Banks(StagingBanks)
  ) u_staging (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .wr_valid_i(stg_wr_valid_i),
    .wr_addr_i (stg_wr_addr_i),
    .wr_data_i (stg_wr_data_i),
    .rd_valid_i(rd_valid),
    .rd_addr_i (rd_addr),
    .rd_valid_o(rd_data_valid),
    .rd_data_o (rd_data)
  );

  lup_lane_feeder_turn u_turn (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .wr_valid_i(turn_valid),
    .wr_lane_i (turn_lane),
    .wr_word_i (turn_word),
    .wr_data_i (rd_data),
    .rd_valid_i(beat_valid),
    .rd_index_i(beat_index),
    .rd_mask_i (beat_tag.lane_mask),
    .rd_data_o (turn_data)
  );

  // lane output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_q <= '0;
    end else begin
      lane_q.valid    <= beat_valid;
      lane_q.sof      <= beat_sof;
      lane_q.eof      <= beat_eof;
      lane_q.tag      <= beat_valid ? beat_tag : '0;
      lane_q.eoj      <= beat_eoj;
      lane_q.eoj_slot <= beat_eoj_slot;
    end
  end

  // Lane data is not reset. Its valid is, and the data register is zeroed between frames.
  always_ff @(posedge clk_i) begin
    lane_data_q <= beat_valid ? turn_data : '0;
  end

  always_comb begin
    lane_o      = lane_q;
    lane_o.data = lane_data_q;
  end

  // assertions
  lane_frame_contiguous_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lane_o.valid && !lane_o.eof |=> lane_o.valid && !lane_o.sof && $stable(
      lane_o.tag
  ))
  else $error("frame on the lane path interrupted");

  lane_sof_starts_frame_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_o.valid && !$past(
      lane_o.valid && !lane_o.eof
  ) |-> lane_o.sof)
  else $error("frame without start");

  lane_token_outside_frame_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_o.eoj |-> !lane_o.valid);

  free_not_more_than_ring_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stg_free_valid_o |-> stg_free_words_o <= (StgAddrWidth + 1)'(StagingWords));

`ifndef SYNTHESIS
  // staging words written by the read DMA and not yet returned, in ring order from free_ptr_q
  logic [StagingWords-1:0] written_q;
  logic [StagingWords-1:0] freeing;
  logic [StgAddrWidth-1:0] free_ptr_q;

  always_comb begin
    for (int w = 0; w < StagingWords; w++) begin
      logic [StgAddrWidth-1:0] distance;
      distance   = StgAddrWidth'(w) - free_ptr_q;
      freeing[w] = stg_free_valid_o && ({1'b0, distance} < stg_free_words_o);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q  <= '0;
      free_ptr_q <= '0;
    end else begin
      written_q <= written_q & ~freeing;
      if (stg_wr_valid_i) begin
        written_q[stg_wr_addr_i] <= 1'b1;
      end
      if (stg_free_valid_o) begin
        free_ptr_q <= free_ptr_q + StgAddrWidth'(stg_free_words_o);
      end
    end
  end

  read_of_written_word_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid |-> written_q[rd_addr])
  else $error("staging read of a word that was not written");

  write_of_free_word_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stg_wr_valid_i |-> !written_q[stg_wr_addr_i] || freeing[stg_wr_addr_i])
  else $error("staging word written twice without being freed");
`endif

  // matrix port, not yet built
  assign hstg_free_valid_o = 1'b0;
  assign hstg_free_words_o = '0;
  assign hseg_ready_o = 1'b0;
  assign mx_o = '0;

  logic unused_hseg;
  assign unused_hseg = ^{stg_wr_ring_i, hseg_valid_i, hseg_i};

endmodule
