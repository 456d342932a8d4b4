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
  output prior_beat_t                       prior_o,
  output logic           [       Slots-1:0] busy_o,
  output logic                              act_o
);

  localparam int unsigned StagingBanks = 4;
  localparam int unsigned SegQueueDepth = 4;

  // load engine
  logic                                        load_start;
  logic                                        load_word;
  logic                                        load_prior;
  frame_kind_e                                 load_kind;
  logic        [StgAddrWidth-1:0]              load_base;
  logic        [UserCntWidth-1:0]              load_columns;
  lane_mask_t                                  load_mask;
  logic                                        load_busy;
  logic                                        load_done;
  logic                                        load_done_word;
  logic                                        load_done_prior;

  // prior words and fields
  logic                                        prior_wr_valid;
  logic        [LaneIdxWidth-1:0]              prior_wr_user;
  logic                                        prior_start;
  logic                                        prior_soft;
  logic        [UserCntWidth-1:0]              prior_users;
  logic        [       Users-1:0][QmWidth-1:0] prior_qm;
  logic        [       Users-1:0][QmWidth-1:0] prior_load_qm;

  // staging read port
  logic                                        rd_valid;
  logic        [StgAddrWidth-1:0]              rd_addr;
  logic                                        rd_data_valid;
  logic        [ RdDataWidth-1:0]              rd_data;

  // turn buffer
  logic                                        turn_valid;
  logic        [LaneIdxWidth-1:0]              turn_lane;
  logic                                        turn_word;
  lane_vec_t                                   turn_data;

  // read-out beat
  logic                                        beat_valid;
  logic                                        beat_sof;
  logic                                        beat_eof;
  logic        [ AntIdxWidth-1:0]              beat_index;
  frame_tag_t                                  beat_tag;
  logic                                        beat_eoj;
  slot_t                                       beat_eoj_slot;

  // output register
  lane_beat_t                                  lane_q;
  lane_vec_t                                   lane_data_q;

  // staging writes of each ring
  logic                                        stg_wr_y;
  logic                                        stg_wr_h;

  logic                                        seq_hold;
  logic                                        seq_frame_busy;
  logic                                        seq_wait_valid;
  slot_t                                       seq_wait_slot;
  group_t                                      seq_wait_group;
  logic        [       Slots-1:0]              seq_busy;
  logic                                        seq_act;

  // unit pairs of stride-15 group-segments, H sequencer to Y sequencer
  logic                                        pair_valid;
  slot_t                                       pair_slot;
  logic                                        pair;
  logic        [       Slots-1:0]              pair_ready;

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
    .half_ready_i      (half_ready_i),
    .pair_valid_i      (pair_valid),
    .pair_slot_i       (pair_slot),
    .pair_i            (pair),
    .pair_ready_o      (pair_ready),
    .llr_credit_valid_i(llr_credit_valid_i),
    .llr_credit_i      (llr_credit_i),
    .hold_i            (seq_hold),
    .frame_busy_o      (seq_frame_busy),
    .load_start_o      (load_start),
    .load_word_o       (load_word),
    .load_prior_o      (load_prior),
    .load_kind_o       (load_kind),
    .load_base_o       (load_base),
    .load_columns_o    (load_columns),
    .load_mask_o       (load_mask),
    .load_busy_i       (load_busy),
    .load_done_i       (load_done),
    .load_done_word_i  (load_done_word),
    .load_done_prior_i (load_done_prior),
    .prior_start_o     (prior_start),
    .prior_soft_o      (prior_soft),
    .prior_users_o     (prior_users),
    .prior_qm_o        (prior_qm),
    .prior_load_qm_o   (prior_load_qm),
    .beat_valid_o      (beat_valid),
    .beat_sof_o        (beat_sof),
    .beat_eof_o        (beat_eof),
    .beat_index_o      (beat_index),
    .beat_tag_o        (beat_tag),
    .beat_eoj_o        (beat_eoj),
    .beat_eoj_slot_o   (beat_eoj_slot),
    .free_valid_o      (stg_free_valid_o),
    .free_words_o      (stg_free_words_o),
    .wait_valid_o      (seq_wait_valid),
    .wait_slot_o       (seq_wait_slot),
    .wait_group_o      (seq_wait_group),
    .busy_o            (seq_busy),
    .act_o             (seq_act)
  );

  lup_lane_feeder_load u_load (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .start_i        (load_start),
    .start_word_i   (load_word),
    .start_prior_i  (load_prior),
    .start_kind_i   (load_kind),
    .start_base_i   (load_base),
    .start_columns_i(load_columns),
    .start_mask_i   (load_mask),
    .busy_o         (load_busy),
    .rd_valid_o     (rd_valid),
    .rd_addr_o      (rd_addr),
    .rd_valid_i     (rd_data_valid),
    .turn_valid_o   (turn_valid),
    .turn_lane_o    (turn_lane),
    .turn_word_o    (turn_word),
    .prior_valid_o  (prior_wr_valid),
    .prior_user_o   (prior_wr_user),
    .done_o         (load_done),
    .done_word_o    (load_done_word),
    .done_prior_o   (load_done_prior)
  );

  lup_lane_feeder_staging #(
    .Banks(StagingBanks)
  ) u_staging (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .wr_valid_i(stg_wr_y),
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

  // prior bytes of Y frames
  lup_lane_feeder_prior #(
    .Cfg(Cfg)
  ) u_prior (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .wr_valid_i   (prior_wr_valid),
    .wr_user_i    (prior_wr_user),
    .wr_data_i    (rd_data),
    .wr_qm_i      (prior_load_qm),
    .start_i      (prior_start),
    .start_soft_i (prior_soft),
    .start_users_i(prior_users),
    .start_qm_i   (prior_qm),
    .beat_valid_i (beat_valid),
    .beat_sof_i   (beat_sof),
    .beat_eof_i   (beat_eof),
    .beat_tag_i   (beat_tag),
    .prior_o      (prior_o)
  );

  // H ring, sequencer, load engine and corner turn
  localparam int unsigned HStagingBanks = 2;
  localparam int unsigned HStagingBankLsb = 1;

  logic                           hload_start;
  logic                           hload_word;
  logic       [HStgAddrWidth-1:0] hload_base;
  logic       [ UserCntWidth-1:0] hload_columns;
  lane_mask_t                     hload_mask;
  logic                           hload_busy;
  logic                           hload_done;
  logic                           hload_done_word;
  logic                           hload_prior_valid;
  logic       [ LaneIdxWidth-1:0] hload_prior_user;
  logic                           hload_done_prior;

  logic                           hrd_valid;
  logic       [ StgAddrWidth-1:0] hrd_addr;
  logic                           hrd_data_valid;
  logic       [  RdDataWidth-1:0] hrd_data;

  logic                           hturn_valid;
  logic       [ LaneIdxWidth-1:0] hturn_lane;
  logic                           hturn_word;
  lane_vec_t                      hturn_data;

  logic                           hbeat_valid;
  logic                           hbeat_sof;
  logic                           hbeat_eof;
  logic       [  AntIdxWidth-1:0] hbeat_index;
  frame_tag_t                     hbeat_tag;

  logic                           h_hold;
  logic                           h_want;
  logic                           h_frame_busy;
  logic                           h_issue;
  slot_t                          h_issue_slot;
  group_t                         h_issue_group;
  logic       [        Slots-1:0] h_busy;
  logic                           h_act;

  assign stg_wr_y = stg_wr_valid_i && !stg_wr_ring_i;
  assign stg_wr_h = stg_wr_valid_i && stg_wr_ring_i;

  // On the lane path an H frame goes ahead of a Y frame or token that is ready in the same cycle.
  assign h_hold   = !Cfg.matrix_port && seq_frame_busy;
  assign seq_hold = !Cfg.matrix_port && (h_want || h_frame_busy);

  lup_lane_feeder_hseq #(
    .SegQueueDepth(SegQueueDepth),
    .LanePath     (!Cfg.matrix_port)
  ) u_hseq (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .job_ctx_i       (job_ctx_i),
    .job_start_i     (job_start_i),
    .kill_i          (kill_i),
    .seg_valid_i     (hseg_valid_i),
    .seg_ready_o     (hseg_ready_o),
    .seg_i           (hseg_i),
    .bpu_done_i      (bpu_done_i),
    .hold_i          (h_hold),
    .want_o          (h_want),
    .frame_busy_o    (h_frame_busy),
    .load_start_o    (hload_start),
    .load_word_o     (hload_word),
    .load_base_o     (hload_base),
    .load_columns_o  (hload_columns),
    .load_mask_o     (hload_mask),
    .load_busy_i     (hload_busy),
    .load_done_i     (hload_done),
    .load_done_word_i(hload_done_word),
    .beat_valid_o    (hbeat_valid),
    .beat_sof_o      (hbeat_sof),
    .beat_eof_o      (hbeat_eof),
    .beat_index_o    (hbeat_index),
    .beat_tag_o      (hbeat_tag),
    .issue_o         (h_issue),
    .issue_slot_o    (h_issue_slot),
    .issue_group_o   (h_issue_group),
    .pair_valid_o    (pair_valid),
    .pair_slot_o     (pair_slot),
    .pair_o          (pair),
    .pair_ready_i    (pair_ready),
    .free_valid_o    (hstg_free_valid_o),
    .free_words_o    (hstg_free_words_o),
    .busy_o          (h_busy),
    .act_o           (h_act)
  );

  // On the matrix port column c sits at word 2c like lane c of a Y frame. On the lane path the
  // second basepoint's columns follow the first's, as the H frame kind reads them. The walk's
  // addresses wrap at the H ring's size through the dropped top bit.
  lup_lane_feeder_load u_hload (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .start_i        (hload_start),
    .start_word_i   (hload_word),
    .start_prior_i  (1'b0),
    .start_kind_i   (Cfg.matrix_port ? FrameY : FrameH),
    .start_base_i   (StgAddrWidth'(hload_base)),
    .start_columns_i(hload_columns),
    .start_mask_i   (hload_mask),
    .busy_o         (hload_busy),
    .rd_valid_o     (hrd_valid),
    .rd_addr_o      (hrd_addr),
    .rd_valid_i     (hrd_data_valid),
    .turn_valid_o   (hturn_valid),
    .turn_lane_o    (hturn_lane),
    .turn_word_o    (hturn_word),
    .prior_valid_o  (hload_prior_valid),
    .prior_user_o   (hload_prior_user),
    .done_o         (hload_done),
    .done_word_o    (hload_done_word),
    .done_prior_o   (hload_done_prior)
  );

  // Reads step by two words, so the bank is taken from address bit 1 to
  // alternate the two banks.
  lup_lane_feeder_staging #(
    .Banks        (HStagingBanks),
    .Words        (HStagingWords),
    .WordAddrWidth(HStgAddrWidth),
    .BankLsb      (HStagingBankLsb)
  ) u_hstaging (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .wr_valid_i(stg_wr_h),
    .wr_addr_i (stg_wr_addr_i[HStgAddrWidth-1:0]),
    .wr_data_i (stg_wr_data_i),
    .rd_valid_i(hrd_valid),
    .rd_addr_i (hrd_addr[HStgAddrWidth-1:0]),
    .rd_valid_o(hrd_data_valid),
    .rd_data_o (hrd_data)
  );

  lup_lane_feeder_turn u_hturn (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .wr_valid_i(hturn_valid),
    .wr_lane_i (hturn_lane),
    .wr_word_i (hturn_word),
    .wr_data_i (hrd_data),
    .rd_valid_i(hbeat_valid),
    .rd_index_i(hbeat_index),
    .rd_mask_i (hbeat_tag.lane_mask),
    .rd_data_o (hturn_data)
  );

  assign busy_o = seq_busy | h_busy;
  assign act_o  = seq_act | h_act;

  logic unused_h_addr;
  assign unused_h_addr = ^{
    hload_prior_valid,
    hload_prior_user,
    hload_done_prior,
    hrd_addr[StgAddrWidth-1:HStgAddrWidth], stg_wr_addr_i[StgAddrWidth-1:HStgAddrWidth]
  };

  // H frames on the matrix port, or on the lane path between Y frames
  if (Cfg.matrix_port) begin : g_matrix
    localparam int unsigned MxTagWidth = BpuIdxWidth + SlotWidth + GroupWidth + SetWidth;

    mx_beat_t                   mx_q;
    user_vec_t                  mx_row_q;
    logic      [MxTagWidth-1:0] mx_tag;

    if (Users > Lanes) begin : g_bad_users
      $error("lup_lane_feeder: %0d users do not fit the %0d columns of an H frame", Users, Lanes);
    end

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

    // lane data, zeroed between frames
    always_ff @(posedge clk_i) begin
      lane_data_q <= beat_valid ? turn_data : '0;
    end

    // matrix port register
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mx_q <= '0;
      end else begin
        mx_q.valid <= hbeat_valid;
        mx_q.sof   <= hbeat_sof;
        mx_q.eof   <= hbeat_eof;
        mx_q.bpu   <= hbeat_valid ? hbeat_tag.bpu_lo : '0;
        mx_q.slot  <= hbeat_valid ? hbeat_tag.slot : '0;
        mx_q.group <= hbeat_valid ? hbeat_tag.group : '0;
        mx_q.set   <= hbeat_valid ? hbeat_tag.set : '0;
      end
    end

    // row data, zeroed between frames
    always_ff @(posedge clk_i) begin
      for (int u = 0; u < Users; u++) begin
        mx_row_q[u] <= hbeat_valid ? hturn_data[u] : '0;
      end
    end

    always_comb begin
      mx_o     = mx_q;
      mx_o.row = mx_row_q;
    end

    assign mx_tag = {mx_o.bpu, mx_o.slot, mx_o.group, mx_o.set};

    logic unused_lane_tag;
    assign unused_lane_tag = ^{hbeat_tag, h_want, h_frame_busy, seq_frame_busy};

    // assertions
    // verilog_format: off
    mx_frame_whole_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      mx_o.sof |->
          (mx_o.valid && !mx_o.eof)
          ##1 (mx_o.valid && !mx_o.sof && !mx_o.eof && $stable(mx_tag)) [* Antennas - 2]
          ##1 (mx_o.valid && !mx_o.sof && mx_o.eof && $stable(mx_tag)))
    else $error("H frame on the matrix port not 64 consecutive rows");

    mx_sof_starts_frame_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      mx_o.valid && !$past(mx_o.valid && !mx_o.eof) |-> mx_o.sof)
    else $error("H frame on the matrix port without start");

    lane_path_y_only_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      lane_o.valid |-> lane_o.tag.kind == FrameY)
    else $error("H frame on the lane path of the 16-layer build");
    // verilog_format: on

  end else begin : g_lane_path
    // lane output register, Y or H read-out
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lane_q <= '0;
      end else begin
        lane_q.valid    <= beat_valid || hbeat_valid;
        lane_q.sof      <= beat_sof || hbeat_sof;
        lane_q.eof      <= beat_eof || hbeat_eof;
        lane_q.tag      <= beat_valid ? beat_tag : (hbeat_valid ? hbeat_tag : '0);
        lane_q.eoj      <= beat_eoj;
        lane_q.eoj_slot <= beat_eoj_slot;
      end
    end

    // lane data, zeroed between frames
    always_ff @(posedge clk_i) begin
      lane_data_q <= beat_valid ? turn_data : (hbeat_valid ? hturn_data : '0);
    end

    assign mx_o = '0;

    // assertions
    // verilog_format: off
    one_frame_on_lanes_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(beat_valid && hbeat_valid) && !(beat_eoj && hbeat_valid))
    else $error("H and Y read-out on the lane path in one cycle");
    // verilog_format: on
  end

  always_comb begin
    lane_o      = lane_q;
    lane_o.data = lane_data_q;
  end

  // verilog_format: off
  h_issued_ahead_of_y_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    h_issue && seq_wait_valid && seq_wait_slot == h_issue_slot &&
        seq_wait_group < h_issue_group);

  no_h_on_lane_stream_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    seg_valid_i |-> seg_i.kind != SegH)
  else $error("H segment on the Y segment stream");

  h_free_not_more_than_ring_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    hstg_free_valid_o |-> hstg_free_words_o <= (HStgAddrWidth + 1)'(HStagingWords));
  // verilog_format: on

`ifndef SYNTHESIS
  // words of pushed H segments not yet returned, and words written and not yet returned
  logic [HStgAddrWidth+1:0] h_held_q;
  logic [HStagingWords-1:0] h_written_q;
  logic [HStagingWords-1:0] h_freeing;
  logic [HStgAddrWidth-1:0] h_free_ptr_q;

  always_comb begin
    for (int w = 0; w < HStagingWords; w++) begin
      logic [HStgAddrWidth-1:0] distance;
      distance     = HStgAddrWidth'(w) - h_free_ptr_q;
      h_freeing[w] = hstg_free_valid_o && ({1'b0, distance} < hstg_free_words_o);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h_held_q     <= '0;
      h_written_q  <= '0;
      h_free_ptr_q <= '0;
    end else begin
      h_held_q <= h_held_q +
                  ((hseg_valid_i && hseg_ready_o) ? (HStgAddrWidth + 2)'(hseg_i.beats) : '0) -
                  (hstg_free_valid_o ? (HStgAddrWidth + 2)'(hstg_free_words_o) : '0);
      h_written_q <= h_written_q & ~h_freeing;
      if (stg_wr_h) begin
        h_written_q[stg_wr_addr_i[HStgAddrWidth-1:0]] <= 1'b1;
      end
      if (hstg_free_valid_o) begin
        h_free_ptr_q <= h_free_ptr_q + HStgAddrWidth'(hstg_free_words_o);
      end
    end
  end

  h_ring_free_of_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hstg_free_valid_o |-> (HStgAddrWidth + 2)'(hstg_free_words_o) <= h_held_q)
  else $error("H ring words returned that were never pushed");

  h_ring_balanced_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    h_busy == '0 && !hstg_free_valid_o |-> h_held_q == '0)
  else $error("H ring words kept after every H segment left");

  h_read_of_written_word_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hrd_valid |-> h_written_q[hrd_addr[HStgAddrWidth-1:0]])
  else $error("H ring read of a word that was not written");

  h_write_of_free_word_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stg_wr_h |-> !h_written_q[stg_wr_addr_i[HStgAddrWidth-1:0]] ||
    h_freeing[stg_wr_addr_i[HStgAddrWidth-1:0]])
  else $error("H ring word written twice without being freed");
`endif

  // assertions
  // verilog_format: off
  lane_frame_contiguous_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    lane_o.valid && !lane_o.eof |=> lane_o.valid && !lane_o.sof && $stable(lane_o.tag))
  else $error("frame on the lane path interrupted");

  lane_sof_starts_frame_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    lane_o.valid && !$past(lane_o.valid && !lane_o.eof) |-> lane_o.sof)
  else $error("frame without start");

  lane_token_outside_frame_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    lane_o.eoj |-> !lane_o.valid);

  free_not_more_than_ring_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    stg_free_valid_o |-> stg_free_words_o <= (StgAddrWidth + 1)'(StagingWords));
  // verilog_format: on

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
      if (stg_wr_y) begin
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
    stg_wr_y |-> !written_q[stg_wr_addr_i] || freeing[stg_wr_addr_i])
  else $error("staging word written twice without being freed");
`endif

  // words of pushed Y segments not yet returned
`ifndef SYNTHESIS
  logic [StgAddrWidth+1:0] y_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      y_held_q <= '0;
    end else begin
      y_held_q <= y_held_q + ((seg_valid_i && seg_ready_o) ? (StgAddrWidth + 2)'(seg_i.beats) : '0) -
                  (stg_free_valid_o ? (StgAddrWidth + 2)'(stg_free_words_o) : '0);
    end
  end

  y_ring_free_of_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stg_free_valid_o |-> (StgAddrWidth + 2)'(stg_free_words_o) <= y_held_q)
  else $error("Y ring words returned that were never pushed");

  y_ring_balanced_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_busy == '0 && !stg_free_valid_o |-> y_held_q == '0)
  else $error("Y ring words kept after every segment left");
`endif

endmodule
