module lup_cover_bind
  import lup_pkg::*;
#(
  parameter int unsigned NumStats = Bpus + 3
) (
  input logic                               clk_i,
  input logic                               rst_ni,
  input logic                               port_rst_ni,
  input apb_req_t                           apb_req_i,
  input apb_rsp_t                           apb_rsp_i,
  input axi_rd_req_t                        axi_rd_req_i,
  input axi_rd_rsp_t                        axi_rd_rsp_i,
  input axi_wr_req_t                        axi_wr_req_i,
  input axi_wr_rsp_t                        axi_wr_rsp_i,
  input logic                               irq_i,
  input job_ctx_array_t                     job_ctx_i,
  input job_start_t                         job_start_i,
  input logic           [        Slots-1:0] kill_i,
  input logic                               desc_rsp_valid_i,
  input logic                               desc_rsp_err_i,
  input logic                               seg_valid_i,
  input logic                               seg_ready_i,
  input seg_t                               seg_i,
  input lane_beat_t                         feeder_lane_i,
  input mx_beat_t                           mx_i,
  input bpu_halves_t    [         Bpus-1:0] half_ready_i,
  input logic                               chunk_valid_i,
  input logic                               chunk_ready_i,
  input chunk_t                             chunk_i,
  input logic                               cpl_req_valid_i,
  input logic                               cpl_req_ready_i,
  input cpl_req_t                           cpl_req_i,
  input logic                               cpl_rsp_valid_i,
  input logic                               cpl_rsp_err_i,
  input logic           [        Slots-1:0] rd_busy_i,
  input logic           [        Slots-1:0] rd_err_i,
  input logic           [        Slots-1:0] feeder_busy_i,
  input logic           [        Slots-1:0] bpu_busy_i,
  input logic           [        Slots-1:0] ipu_busy_i,
  input logic           [        Slots-1:0] wr_idle_i,
  input logic           [        Slots-1:0] wr_err_i,
  input stat_inc_t      [     NumStats-1:0] stats_i,
  input logic                               h_want_i,
  input logic                               y_frame_busy_i,
  input logic                               y_walk_emits_i,
  input seg_kind_e                          y_walk_kind_i,
  input logic           [   StgAddrWidth:0] y_ring_words_i,
  input logic           [SegBeatsWidth-1:0] y_walk_beats_i,
  input logic                               h_walk_job_i,
  input logic           [  HStgAddrWidth:0] h_ring_words_i,
  input logic           [SegBeatsWidth-1:0] h_walk_beats_i,
  input logic                               hdr_read_error_i,
  input logic                               split_burst_i,
  input logic                               split_part_last_i,
  input logic           [SegBeatsWidth-1:0] split_tail_beats_i,
  input logic           [SegBeatsWidth-1:0] split_prior_beats_i,
  input logic                               map_valid_i,
  input logic           [      QmWidth-1:0] map_bits_i,
  input logic           [ UserIdxWidth-1:0] map_user_i,
  input eq_out_t                            eq_out_i,
  input pic_out_t                           pic_out_i,
  input lane_mask_t                         pic_lane_mask_i,
  input logic                               llr_walk_i,
  input logic                               llr_walk_soft_i
);

  localparam int unsigned StatFft = 0;
  localparam int unsigned StatEq = 1;
  localparam int unsigned StatLlr = 2;
  localparam int unsigned StatBpu = 3;

  // context of the job that starts, and of the other slot
  job_ctx_t start_ctx;
  job_ctx_t other_ctx;
  assign start_ctx = job_ctx_i[job_start_i.slot];
  assign other_ctx = job_ctx_i[~job_start_i.slot];

  // modulation of the user of the chunk that is accepted
  logic chunk_fire;
  logic [QmWidth-1:0] chunk_qm;
  assign chunk_fire = chunk_valid_i && chunk_ready_i && !chunk_i.eoj;
  assign chunk_qm   = job_ctx_i[chunk_i.slot].qm[chunk_i.user];

  // first cycle of a frame from the lane feeder
  logic y_sof;
  logic h_sof;
  assign y_sof = feeder_lane_i.valid && feeder_lane_i.sof && feeder_lane_i.tag.kind == FrameY;
  assign h_sof = feeder_lane_i.valid && feeder_lane_i.sof && feeder_lane_i.tag.kind == FrameH;

  logic [Bpus-1:0] both_halves_ready;
  logic [Bpus-1:0] halves_two_slots;
  always_comb begin
    for (int k = 0; k < Bpus; k++) begin
      both_halves_ready[k] = half_ready_i[k][0].valid && half_ready_i[k][1].valid;
      halves_two_slots[k]  = both_halves_ready[k] &&
          half_ready_i[k][0].slot != half_ready_i[k][1].slot;
    end
  end

  logic [Bpus-1:0] bpu_floors;
  always_comb begin
    for (int k = 0; k < Bpus; k++) begin
      bpu_floors[k] = stats_i[StatBpu+k].valid && stats_i[StatBpu+k].floors != '0;
    end
  end

  // status and detail bytes of the completion entry that is accepted
  logic cpl_fire;
  logic [7:0] cpl_status;
  logic [7:0] cpl_detail;
  assign cpl_fire   = cpl_req_valid_i && cpl_req_ready_i;
  assign cpl_status = cpl_req_i.data[8*8+:8];
  assign cpl_detail = cpl_req_i.data[9*8+:8];

  logic both_slots_valid;
  assign both_slots_valid = job_ctx_i[0].valid && job_ctx_i[1].valid;

  // interference vectors of the job that starts, and of the other slot
  logic [UserCntWidth-1:0] start_vectors;
  logic [UserCntWidth-1:0] other_vectors;
  assign start_vectors = start_ctx.columns - start_ctx.users;
  assign other_vectors = other_ctx.columns - other_ctx.users;

  // next segment of each walker with too few free words in its ring
  logic y_ring_full;
  logic h_ring_full;
  assign y_ring_full = y_walk_emits_i && y_walk_kind_i == SegY &&
      y_ring_words_i < (StgAddrWidth + 1)'(y_walk_beats_i);
  assign h_ring_full = h_walk_job_i && h_ring_words_i < (HStgAddrWidth + 1)'(h_walk_beats_i);

  // AXI bursts between address and last response, counted at the ports
  logic ar_fire;
  logic r_last_fire;
  logic aw_fire;
  logic b_fire;
  assign ar_fire     = axi_rd_req_i.ar_valid && axi_rd_rsp_i.ar_ready;
  assign r_last_fire = axi_rd_rsp_i.r_valid && axi_rd_req_i.r_ready && axi_rd_rsp_i.r.last;
  assign aw_fire     = axi_wr_req_i.aw_valid && axi_wr_rsp_i.aw_ready;
  assign b_fire      = axi_wr_rsp_i.b_valid && axi_wr_req_i.b_ready;

  // Bench-only counters that start at zero, so that the random initial
  // state of a test cannot count as a reset with bursts open.
  logic [5:0] rd_open_q = '0;
  logic [6:0] wr_open_q = '0;
  always_ff @(posedge clk_i) begin
    if (!port_rst_ni) begin
      rd_open_q <= '0;
      wr_open_q <= '0;
    end else begin
      rd_open_q <= rd_open_q + 6'(ar_fire) - 6'(r_last_fire);
      wr_open_q <= wr_open_q + 7'(aw_fire) - 7'(b_fire);
    end
  end

  // soft mapper of lup_pic: bits of the user mapped before this one
  logic [QmWidth-1:0] map_bits_before_q;
  always_ff @(posedge clk_i) begin
    if (map_valid_i) begin
      map_bits_before_q <= map_bits_i;
    end
  end

  // The splitter reads a Y segment's prior block as the segment's second part,
  // after it has cleared that part's beat count. A block has at most 16 beats,
  // the longest burst, so a burst that ends before the block does ends at 4 KB.
  logic prior_page_split;
  assign prior_page_split = split_burst_i && split_prior_beats_i != '0 &&
      split_tail_beats_i == '0 && !split_part_last_i;

  logic [Bpus-1:0] bpu_floors_soft;
  always_comb begin
    for (int k = 0; k < Bpus; k++) begin
      bpu_floors_soft[k] = bpu_floors[k] && job_ctx_i[stats_i[StatBpu+k].slot].soft_input;
    end
  end

  // valid lanes of a beat of lup_pic whose NPI is zero
  lane_mask_t npi_zero;
  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      npi_zero[l] = pic_out_i.valid && pic_lane_mask_i[l] && pic_out_i.npi[l] == '0;
    end
  end

  // The steps of a walk leave the LLR unit's lane pipeline LlrStages cycles after
  // the walk, so a frame that arrives before then meets the last frame inside the unit.
  localparam int unsigned LlrStages = 10;

  logic [LlrStages-1:0] llr_walked_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      llr_walked_q <= '0;
    end else begin
      llr_walked_q <= {llr_walked_q[LlrStages-2:0], llr_walk_i};
    end
  end

  // a frame's results reach the LLR unit while it holds a frame of the other kind
  logic llr_holds;
  logic soft_after_plain;
  logic plain_after_soft;
  assign llr_holds = llr_walk_i || llr_walked_q != '0;
  assign soft_after_plain = eq_out_i.done && eq_out_i.tag.soft_input && llr_holds &&
      !llr_walk_soft_i;
  assign plain_after_soft = eq_out_i.done && !eq_out_i.tag.soft_input && llr_holds &&
      llr_walk_soft_i;

  // verilog_format: off
  // job modes
  job_stride5_antenna_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    job_start_i.valid && !start_ctx.stride15 && !start_ctx.beamspace);
  job_stride15_antenna_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    job_start_i.valid && start_ctx.stride15 && !start_ctx.beamspace);
  job_one_user_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    job_start_i.valid && start_ctx.users == UserCntWidth'(1));
  job_eight_users_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    job_start_i.valid && start_ctx.users == UserCntWidth'(Users));
  job_one_symbol_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    job_start_i.valid && start_ctx.nsym == SymWidth'(1));
  job_thirteen_symbols_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    job_start_i.valid && start_ctx.nsym == SymWidth'(MaxSymbols));
  job_one_group_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    job_start_i.valid && start_ctx.groups == GroupWidth'(1));
  job_gating_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    job_start_i.valid && (start_ctx.thr_data != '0 || start_ctx.thr_matrix != '0));
  job_zero_noise_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    job_start_i.valid && start_ctx.noise_var == '0);
  job_llr_unaligned_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    job_start_i.valid && start_ctx.llr_base[0][4:0] != '0);

  // back-to-back jobs
  job_overlap_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    job_start_i.valid && other_ctx.valid);
  job_stride_change_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    job_start_i.valid && other_ctx.valid && other_ctx.stride15 != start_ctx.stride15);

  // interference vectors
  job_irc_antenna_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    job_start_i.valid && start_vectors != '0 && !start_ctx.beamspace);
  job_irc_all_columns_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    job_start_i.valid && start_vectors != '0 && start_ctx.columns == UserCntWidth'(Users));
  job_irc_change_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    job_start_i.valid && other_ctx.valid && other_vectors != start_vectors);

  // channel sets
  job_one_set_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    job_start_i.valid && start_ctx.sets == (SetWidth + 1)'(1));
  job_two_sets_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    job_start_i.valid && start_ctx.sets == (SetWidth + 1)'(2));
  job_thirteen_sets_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    job_start_i.valid && start_ctx.sets == (SetWidth + 1)'(MaxSymbols));
  y_frame_partial_pair1_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    y_sof && feeder_lane_i.tag.stride15 && feeder_lane_i.tag.pair &&
        feeder_lane_i.tag.lane_mask != '1);
  y_ring_full_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    y_ring_full);
  h_ring_full_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    h_ring_full);

  // modulation of written LLR chunks
  chunk_qpsk_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    chunk_fire && chunk_qm == QmWidth'(2));
  chunk_16qam_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    chunk_fire && chunk_qm == QmWidth'(4));
  chunk_64qam_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    chunk_fire && chunk_qm == QmWidth'(6));
  chunk_256qam_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    chunk_fire && chunk_qm == QmWidth'(8));

  // group widths of Y frames
  y_frame_lanes4_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    y_sof && feeder_lane_i.tag.lane_mask == lane_mask_t'(16'h000f));
  y_frame_lanes8_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    y_sof && feeder_lane_i.tag.lane_mask == lane_mask_t'(16'h00ff));
  y_frame_lanes12_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    y_sof && feeder_lane_i.tag.lane_mask == lane_mask_t'(16'h0fff));
  y_frame_lanes16_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    y_sof && feeder_lane_i.tag.lane_mask == lane_mask_t'(16'hffff));


  // kill of a job in every stage that holds it
  kill_reading_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    (kill_i & rd_busy_i) != '0);
  kill_feeding_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    (kill_i & feeder_busy_i) != '0);
  kill_building_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    (kill_i & bpu_busy_i) != '0);
  kill_halves_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    (kill_i & ipu_busy_i) != '0);
  kill_writing_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    (kill_i & ~wr_idle_i) != '0);
  kill_other_slot_running_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    kill_i[0] != kill_i[1] && both_slots_valid);

  // errors
  desc_fetch_error_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    desc_rsp_valid_i && desc_rsp_err_i);
  read_error_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    rd_err_i != '0);
  read_error_segment_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    seg_valid_i && seg_ready_i && seg_i.err);
  write_error_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    wr_err_i != '0);
  completion_write_error_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_rsp_valid_i && cpl_rsp_err_i);
  apb_error_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    apb_req_i.psel && apb_req_i.penable && apb_rsp_i.pready && apb_rsp_i.pslverr);
  read_error_other_slot_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    rd_err_i != '0 && both_slots_valid);

  // completion entries by status, and descriptor errors by failing check
  cpl_ok_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_fire && cpl_status == StatusOk);
  cpl_desc_error_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_fire && cpl_status == StatusDescError);
  cpl_read_error_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_fire && cpl_status == StatusReadError);
  cpl_write_error_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_fire && cpl_status == StatusWriteError);
  cpl_aborted_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_fire && cpl_status == StatusAborted);
  cpl_timeout_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_fire && cpl_status == StatusTimeout);
  desc_check_users_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_fire && cpl_status == StatusDescError && cpl_detail == DescUsers);
  desc_check_symbols_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_fire && cpl_status == StatusDescError && cpl_detail == DescSymbols);
  desc_check_nsc_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_fire && cpl_status == StatusDescError && cpl_detail == DescNsc);
  desc_check_stride_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_fire && cpl_status == StatusDescError && cpl_detail == DescStride);
  desc_check_mode_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_fire && cpl_status == StatusDescError && cpl_detail == DescMode);
  desc_check_qm_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_fire && cpl_status == StatusDescError && cpl_detail == DescQm);
  desc_check_h_base_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_fire && cpl_status == StatusDescError && cpl_detail == DescHBase);
  desc_check_y_base_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_fire && cpl_status == StatusDescError && cpl_detail == DescYBase);
  desc_check_y_pitch_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_fire && cpl_status == StatusDescError && cpl_detail == DescYPitch);
  desc_check_llr_base_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_fire && cpl_status == StatusDescError && cpl_detail == DescLlrBase);
  desc_check_llr_overlap_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_fire && cpl_status == StatusDescError && cpl_detail == DescLlrOverlap);
  desc_check_reserved_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_fire && cpl_status == StatusDescError && cpl_detail == DescReserved);
  desc_check_set_starts_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_fire && cpl_status == StatusDescError && cpl_detail == DescSetStarts);

  // reset of the block with AXI bursts open
  reset_read_open_c : cover property (@(posedge clk_i)
    !port_rst_ni && rd_open_q != '0);
  reset_write_open_c : cover property (@(posedge clk_i)
    !port_rst_ni && wr_open_q != '0);

  // flow control
  seg_stall_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    seg_valid_i && !seg_ready_i);
  chunk_stall_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    chunk_valid_i && !chunk_ready_i);
  completion_stall_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_req_valid_i && !cpl_req_ready_i);
  ar_stall_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    axi_rd_req_i.ar_valid && !axi_rd_rsp_i.ar_ready);
  aw_stall_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    axi_wr_req_i.aw_valid && !axi_wr_rsp_i.aw_ready);
  w_stall_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    axi_wr_req_i.w_valid && !axi_wr_rsp_i.w_ready);
  w_stall_stride_change_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    axi_wr_req_i.w_valid && !axi_wr_rsp_i.w_ready && both_slots_valid &&
    job_ctx_i[0].stride15 != job_ctx_i[1].stride15);

  // matrix double buffer
  halves_both_ready_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    both_halves_ready != '0);
  halves_two_slots_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    halves_two_slots != '0);

  // statistics
  stat_llr_saturation_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    stats_i[StatLlr].valid && stats_i[StatLlr].saturations != '0);
  stat_floor_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    bpu_floors != '0);

  // completion
  irq_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    irq_i);

  // soft input
  prior_qpsk_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    map_valid_i && map_bits_i == QmWidth'(2));
  prior_16qam_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    map_valid_i && map_bits_i == QmWidth'(4));
  prior_64qam_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    map_valid_i && map_bits_i == QmWidth'(6));
  prior_256qam_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    map_valid_i && map_bits_i == QmWidth'(8));
  prior_mixed_qm_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    map_valid_i && map_user_i != '0 && map_bits_i != map_bits_before_q);
  prior_block_page_split_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    prior_page_split);
  soft_floor_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    bpu_floors_soft != '0);
  soft_npi_zero_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    npi_zero != '0);
  plain_after_soft_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    plain_after_soft);
  soft_after_plain_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    soft_after_plain);
  desc_check_prior_base_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_fire && cpl_status == StatusDescError && cpl_detail == DescPriorBase);
  desc_check_prior_header_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_fire && cpl_status == StatusDescError && cpl_detail == DescPriorHdr);
  prior_header_read_error_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    hdr_read_error_i);

  // The 16-layer build has no FFT and no gating, rejects beamspace jobs and
  // sends its H frames on the matrix port, so these points exist only in the
  // 8-user builds, and the matrix port's only in the 16-layer build.
  if (Users <= 8) begin : g_lane_path_h
    job_stride5_beamspace_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
      job_start_i.valid && !start_ctx.stride15 && start_ctx.beamspace);
    job_stride15_beamspace_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
      job_start_i.valid && start_ctx.stride15 && start_ctx.beamspace);
    job_mode_change_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
      job_start_i.valid && other_ctx.valid && other_ctx.beamspace != start_ctx.beamspace);
    job_irc_beamspace_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
      job_start_i.valid && start_vectors != '0 && start_ctx.beamspace);
    y_frame_beamspace_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
      y_sof && feeder_lane_i.tag.beamspace);
    h_frame_two_basepoints_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
      h_sof && feeder_lane_i.tag.bpu_lo_valid && feeder_lane_i.tag.bpu_hi_valid);
    h_frame_one_basepoint_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
      h_sof && feeder_lane_i.tag.bpu_lo_valid && !feeder_lane_i.tag.bpu_hi_valid);
    h_frame_stride15_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
      h_sof && feeder_lane_i.tag.stride15);
    h_frame_while_building_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
      h_sof && (bpu_busy_i != '0));
    h_frame_behind_y_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
      h_want_i && y_frame_busy_i);
    stat_fft_saturation_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
      stats_i[StatFft].valid && stats_i[StatFft].saturations != '0);
    stat_gated_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
      stats_i[StatEq].valid && stats_i[StatEq].gated != '0);
  end else begin : g_matrix_port
    h_matrix_frame_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
      mx_i.valid && mx_i.sof);
    h_matrix_frame_back_to_back_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
      mx_i.valid && mx_i.eof ##1 mx_i.valid && mx_i.sof);
    h_matrix_frame_while_building_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
      mx_i.valid && mx_i.sof && (bpu_busy_i != '0));
    job_more_than_eight_users_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
      job_start_i.valid && start_ctx.users > UserCntWidth'(8));
  end
  // verilog_format: on

endmodule

bind lup_top lup_cover_bind u_cover (
  .clk_i              (clk_i),
  .rst_ni             (rst_n),
  .port_rst_ni        (rst_ni),
  .apb_req_i          (apb_req_i),
  .apb_rsp_i          (apb_rsp_o),
  .axi_rd_req_i       (axi_rd_req_o),
  .axi_rd_rsp_i       (axi_rd_rsp_i),
  .axi_wr_req_i       (axi_wr_req_o),
  .axi_wr_rsp_i       (axi_wr_rsp_i),
  .irq_i              (irq_o),
  .job_ctx_i          (job_ctx),
  .job_start_i        (job_start),
  .kill_i             (kill),
  .desc_rsp_valid_i   (desc_rsp_valid),
  .desc_rsp_err_i     (desc_rsp_err),
  .seg_valid_i        (seg_valid),
  .seg_ready_i        (seg_ready),
  .seg_i              (seg),
  .feeder_lane_i      (feeder_lane),
  .mx_i               (mx),
  .half_ready_i       (half_ready),
  .chunk_valid_i      (chunk_valid),
  .chunk_ready_i      (chunk_ready),
  .chunk_i            (chunk),
  .cpl_req_valid_i    (cpl_req_valid),
  .cpl_req_ready_i    (cpl_req_ready),
  .cpl_req_i          (cpl_req),
  .cpl_rsp_valid_i    (cpl_rsp_valid),
  .cpl_rsp_err_i      (cpl_rsp_err),
  .rd_busy_i          (rd_busy),
  .rd_err_i           (rd_err),
  .feeder_busy_i      (feeder_busy),
  .bpu_busy_i         (bpu_busy_any),
  .ipu_busy_i         (ipu_busy),
  .wr_idle_i          (wr_idle),
  .wr_err_i           (wr_err),
  .stats_i            (stats),
  // Unit internals are taken by hierarchical name. The H walker's started bit of its current
  // slot stands in for its run state, because Verilator cannot name the walker's enum here.
  .h_want_i           (u_lane_feeder.h_want),
  .y_frame_busy_i     (u_lane_feeder.seq_frame_busy),
  .y_walk_emits_i     (u_rd_dma.u_walk.cand_emits),
  .y_walk_kind_i      (u_rd_dma.u_walk.cand_kind),
  .y_ring_words_i     (u_rd_dma.u_walk.stg_credit),
  .y_walk_beats_i     (u_rd_dma.u_walk.cand_beats),
  .h_walk_job_i       (u_rd_dma.u_hstream.u_hwalk.started_q[u_rd_dma.u_hstream.u_hwalk.cur_slot_q]),
  .h_ring_words_i     (u_rd_dma.u_hstream.u_hwalk.stg_credit),
  .h_walk_beats_i     (u_rd_dma.u_hstream.u_hwalk.cand_beats),
  .hdr_read_error_i   (u_job_engine.header_read_error),
  .split_burst_i      (u_rd_dma.u_split.burst_go),
  .split_part_last_i  (u_rd_dma.u_split.part_last),
  .split_tail_beats_i (u_rd_dma.u_split.tail_beats_q),
  .split_prior_beats_i(u_rd_dma.u_split.seg_q.prior_beats),
  .map_valid_i        (u_pic.u_walk.map_valid_q),
  .map_bits_i         (u_pic.u_walk.map_bits_q),
  .map_user_i         (u_pic.u_walk.map_tag_q.user),
  .eq_out_i           (eq_out),
  .pic_out_i          (pic_out),
  .pic_lane_mask_i    (u_llr.beat_mask),
  .llr_walk_i         (u_llr.walk_q),
  .llr_walk_soft_i    (u_llr.soft_q)
);
