module lup_top
  import lup_pkg::*;
#(
  parameter cfg_t Cfg = CfgFr2,
  parameter type axi_rd_req_t = lup_pkg::axi_rd_req_t,
  parameter type axi_rd_rsp_t = lup_pkg::axi_rd_rsp_t,
  parameter type axi_wr_req_t = lup_pkg::axi_wr_req_t,
  parameter type axi_wr_rsp_t = lup_pkg::axi_wr_rsp_t,
  parameter type apb_req_t = lup_pkg::apb_req_t,
  parameter type apb_rsp_t = lup_pkg::apb_rsp_t
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  input  apb_req_t    apb_req_i,
  output apb_rsp_t    apb_rsp_o,
  output axi_rd_req_t axi_rd_req_o,
  input  axi_rd_rsp_t axi_rd_rsp_i,
  output axi_wr_req_t axi_wr_req_o,
  input  axi_wr_rsp_t axi_wr_rsp_i,
  output logic        irq_o
);

  localparam int unsigned NumStats = Bpus + 3;
  localparam int unsigned StatFft = 0;
  localparam int unsigned StatEq = 1;
  localparam int unsigned StatLlr = 2;
  localparam int unsigned StatBpu = 3;

  logic rst_n;

  // job engine outputs
  job_ctx_array_t job_ctx;
  job_start_t job_start;
  logic [Slots-1:0] kill;

  // descriptor fetch
  logic desc_req_valid;
  logic desc_req_ready;
  addr_t desc_req_addr;
  logic desc_req_header;
  logic desc_rsp_valid;
  logic [RdDataWidth-1:0] desc_rsp_data;
  logic desc_rsp_err;
  logic desc_rsp_last;

  // read DMA to lane feeder
  logic stg_wr_valid;
  logic [StgAddrWidth-1:0] stg_wr_addr;
  logic [RdDataWidth-1:0] stg_wr_data;
  logic stg_wr_ring;
  logic stg_free_valid;
  logic [StgAddrWidth:0] stg_free_words;
  logic hstg_free_valid;
  logic [HStgAddrWidth:0] hstg_free_words;
  logic seg_valid;
  logic seg_ready;
  seg_t seg;
  logic hseg_valid;
  logic hseg_ready;
  seg_t hseg;

  // matrix port of the 16-layer build
  mx_beat_t mx;

  // lane path
  lane_beat_t feeder_lane;
  lane_beat_t fft_lane;
  ipu_out_t ipu_out;
  ipu_soft_t ipu_soft;
  eq_out_t eq_out;

  // soft input
  prior_beat_t feeder_prior;
  pic_out_t pic_out;

  logic chunk_valid;
  logic chunk_ready;
  chunk_t chunk;
  logic llr_credit_valid;
  logic [UserCntWidth-1:0] llr_credit_entries;

  // basepoint units and matrix double buffer
  bpu_out_t [Bpus-1:0] bpu_out;
  logic [Bpus-1:0] bpu_done;
  logic [Bpus-1:0] w_free;
  bpu_halves_t [Bpus-1:0] half_ready;
  logic [Bpus-1:0][Slots-1:0] bpu_busy;
  logic [Slots-1:0] bpu_busy_any;

  // completion entries
  logic cpl_req_valid;
  logic cpl_req_ready;
  cpl_req_t cpl_req;
  logic cpl_rsp_valid;
  logic cpl_rsp_err;
  logic cpl_hold;

  // slot status toward the job engine
  logic [Slots-1:0] rd_busy;
  logic [Slots-1:0] rd_err;
  logic [Slots-1:0] feeder_busy;
  logic [Slots-1:0] ipu_busy;
  logic [Slots-1:0] wr_eoj;
  logic [Slots-1:0] wr_idle;
  logic [Slots-1:0] wr_err;
  logic act_rd;
  logic act_wr;
  logic act_frame;

  stat_inc_t [NumStats-1:0] stats;

  // reset release
  lup_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // job engine
  lup_job_engine #(
    .Cfg      (Cfg),
    .NumStats (NumStats),
    .apb_req_t(apb_req_t),
    .apb_rsp_t(apb_rsp_t)
  ) u_job_engine (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .apb_req_i        (apb_req_i),
    .apb_rsp_o        (apb_rsp_o),
    .irq_o            (irq_o),
    .desc_req_valid_o (desc_req_valid),
    .desc_req_ready_i (desc_req_ready),
    .desc_req_addr_o  (desc_req_addr),
    .desc_req_header_o(desc_req_header),
    .desc_rsp_valid_i (desc_rsp_valid),
    .desc_rsp_data_i  (desc_rsp_data),
    .desc_rsp_err_i   (desc_rsp_err),
    .desc_rsp_last_i  (desc_rsp_last),
    .job_ctx_o        (job_ctx),
    .job_start_o      (job_start),
    .kill_o           (kill),
    .rd_busy_i        (rd_busy),
    .rd_err_i         (rd_err),
    .feeder_busy_i    (feeder_busy),
    .bpu_busy_i       (bpu_busy_any),
    .ipu_busy_i       (ipu_busy),
    .wr_eoj_i         (wr_eoj),
    .wr_idle_i        (wr_idle),
    .wr_err_i         (wr_err),
    .cpl_req_valid_o  (cpl_req_valid),
    .cpl_req_ready_i  (cpl_req_ready),
    .cpl_req_o        (cpl_req),
    .cpl_rsp_valid_i  (cpl_rsp_valid),
    .cpl_rsp_err_i    (cpl_rsp_err),
    .cpl_hold_o       (cpl_hold),
    .act_rd_i         (act_rd),
    .act_wr_i         (act_wr),
    .act_frame_i      (act_frame),
    .stats_i          (stats)
  );

  // read DMA
  lup_rd_dma #(
    .Cfg         (Cfg),
    .axi_rd_req_t(axi_rd_req_t),
    .axi_rd_rsp_t(axi_rd_rsp_t)
  ) u_rd_dma (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .axi_rd_req_o     (axi_rd_req_o),
    .axi_rd_rsp_i     (axi_rd_rsp_i),
    .desc_req_valid_i (desc_req_valid),
    .desc_req_ready_o (desc_req_ready),
    .desc_req_addr_i  (desc_req_addr),
    .desc_req_header_i(desc_req_header),
    .desc_rsp_valid_o (desc_rsp_valid),
    .desc_rsp_data_o  (desc_rsp_data),
    .desc_rsp_err_o   (desc_rsp_err),
    .desc_rsp_last_o  (desc_rsp_last),
    .job_ctx_i        (job_ctx),
    .job_start_i      (job_start),
    .kill_i           (kill),
    .stg_wr_valid_o   (stg_wr_valid),
    .stg_wr_addr_o    (stg_wr_addr),
    .stg_wr_data_o    (stg_wr_data),
    .stg_wr_ring_o    (stg_wr_ring),
    .stg_free_valid_i (stg_free_valid),
    .stg_free_words_i (stg_free_words),
    .hstg_free_valid_i(hstg_free_valid),
    .hstg_free_words_i(hstg_free_words),
    .seg_valid_o      (seg_valid),
    .seg_ready_i      (seg_ready),
    .seg_o            (seg),
    .hseg_valid_o     (hseg_valid),
    .hseg_ready_i     (hseg_ready),
    .hseg_o           (hseg),
    .busy_o           (rd_busy),
    .rd_err_o         (rd_err),
    .act_o            (act_rd)
  );

  // lane feeder
  lup_lane_feeder #(
    .Cfg(Cfg)
  ) u_lane_feeder (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .job_ctx_i         (job_ctx),
    .job_start_i       (job_start),
    .kill_i            (kill),
    .stg_wr_valid_i    (stg_wr_valid),
    .stg_wr_addr_i     (stg_wr_addr),
    .stg_wr_data_i     (stg_wr_data),
    .stg_wr_ring_i     (stg_wr_ring),
    .stg_free_valid_o  (stg_free_valid),
    .stg_free_words_o  (stg_free_words),
    .hstg_free_valid_o (hstg_free_valid),
    .hstg_free_words_o (hstg_free_words),
    .seg_valid_i       (seg_valid),
    .seg_ready_o       (seg_ready),
    .seg_i             (seg),
    .hseg_valid_i      (hseg_valid),
    .hseg_ready_o      (hseg_ready),
    .hseg_i            (hseg),
    .bpu_done_i        (bpu_done),
    .half_ready_i      (half_ready),
    .llr_credit_valid_i(llr_credit_valid),
    .llr_credit_i      (llr_credit_entries),
    .lane_o            (feeder_lane),
    .mx_o              (mx),
    .prior_o           (feeder_prior),
    .busy_o            (feeder_busy),
    .act_o             (act_frame)
  );

  // beamspace FFT, or straight lanes in the FR1 build
  if (Cfg.has_fft) begin : g_fft
    lup_fft #(
      .Cfg(Cfg)
    ) u_fft (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .lane_i(feeder_lane),
      .lane_o(fft_lane),
      .stat_o(stats[StatFft])
    );
  end else begin : g_no_fft
    assign fft_lane = feeder_lane;
    assign stats[StatFft] = '0;
  end

  // basepoint units
  for (genvar k = 0; k < Bpus; k++) begin : g_bpu
    lup_bpu #(
      .Cfg  (Cfg),
      .Index(k)
    ) u_bpu (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .job_ctx_i(job_ctx),
      .lane_i   (fft_lane),
      .mx_i     (mx),
      .w_free_i (w_free[k]),
      .out_o    (bpu_out[k]),
      .done_o   (bpu_done[k]),
      .busy_o   (bpu_busy[k]),
      .stat_o   (stats[StatBpu+k])
    );
  end

  always_comb begin
    bpu_busy_any = '0;
    for (int k = 0; k < Bpus; k++) begin
      bpu_busy_any |= bpu_busy[k];
    end
  end

  // interpolator and matrix double buffer
  lup_ipu #(
    .Cfg(Cfg)
  ) u_ipu (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .kill_i      (kill),
    .lane_i      (fft_lane),
    .bpu_i       (bpu_out),
    .w_free_o    (w_free),
    .half_ready_o(half_ready),
    .out_o       (ipu_out),
    .soft_o      (ipu_soft),
    .busy_o      (ipu_busy)
  );

  // equalizer
  lup_eq #(
    .Cfg(Cfg)
  ) u_eq (
    .clk_i    (clk_i),
    .rst_ni   (rst_n),
    .job_ctx_i(job_ctx),
    .in_i     (ipu_out),
    .out_o    (eq_out),
    .stat_o   (stats[StatEq])
  );

  // cancellation terms of soft-input frames
  lup_pic #(
    .Cfg(Cfg)
  ) u_pic (
    .clk_i    (clk_i),
    .rst_ni   (rst_n),
    .job_ctx_i(job_ctx),
    .prior_i  (feeder_prior),
    .soft_i   (ipu_soft),
    .eq_i     (eq_out),
    .pic_o    (pic_out)
  );

  // LLR unit
  lup_llr #(
    .Cfg(Cfg)
  ) u_llr (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .job_ctx_i       (job_ctx),
    .in_i            (eq_out),
    .pic_i           (pic_out),
    .chunk_valid_o   (chunk_valid),
    .chunk_ready_i   (chunk_ready),
    .chunk_o         (chunk),
    .credit_valid_o  (llr_credit_valid),
    .credit_entries_o(llr_credit_entries),
    .stat_o          (stats[StatLlr])
  );

  // write DMA
  lup_wr_dma #(
    .Cfg         (Cfg),
    .axi_wr_req_t(axi_wr_req_t),
    .axi_wr_rsp_t(axi_wr_rsp_t)
  ) u_wr_dma (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .axi_wr_req_o   (axi_wr_req_o),
    .axi_wr_rsp_i   (axi_wr_rsp_i),
    .job_ctx_i      (job_ctx),
    .job_start_i    (job_start),
    .kill_i         (kill),
    .chunk_valid_i  (chunk_valid),
    .chunk_ready_o  (chunk_ready),
    .chunk_i        (chunk),
    .cpl_req_valid_i(cpl_req_valid),
    .cpl_req_ready_o(cpl_req_ready),
    .cpl_req_i      (cpl_req),
    .cpl_rsp_valid_o(cpl_rsp_valid),
    .cpl_rsp_err_o  (cpl_rsp_err),
    .cpl_hold_i     (cpl_hold),
    .eoj_o          (wr_eoj),
    .idle_o         (wr_idle),
    .err_o          (wr_err),
    .act_o          (act_wr)
  );

  // The hardware takes these sizes from the package and the build defines, so
  // a configuration that disagrees with them would go unnoticed.
  if (int'(Cfg.users) != Users || int'(Cfg.bpus) != Bpus || int'(Cfg.lanes) != Lanes ||
      int'(Cfg.antennas) != Antennas) begin : g_bad_cfg_sizes
    $error("lup_top: Cfg sizes differ from the package");
  end

  if (int'(Cfg.addr_width) != AddrWidth || int'(Cfg.rd_id_width) != IdWidth ||
      int'(Cfg.wr_id_width) != IdWidth || int'(Cfg.wr_data_width) != WrDataWidth) begin : g_bad_cfg_ports
    $error("lup_top: Cfg port widths differ from the package");
  end

  if (int'(Cfg.staging_bytes) != StagingBytes ||
      int'(Cfg.h_staging_bytes) != HStagingBytes) begin : g_bad_cfg_staging
    $error("lup_top: Cfg staging sizes differ from the package");
  end

  // assertions
`ifndef SYNTHESIS
  // verilog_format: off
  // No port takes or starts a transfer while the block is in reset. It is
  // checked from the second edge in reset on, because a random start state can
  // leave the synchronized reset low from time zero. The units' flops then see
  // no falling edge and clear only at the first clock edge in simulation,
  // where silicon clears them as soon as reset is low.
  quiet_in_reset_a : assert property (@(posedge clk_i)
    (!rst_ni || !rst_n) ##1 (!rst_ni || !rst_n) |->
        !apb_rsp_o.pready && !axi_rd_req_o.ar_valid && !axi_rd_req_o.r_ready &&
        !axi_wr_req_o.aw_valid && !axi_wr_req_o.w_valid && !axi_wr_req_o.b_ready && !irq_o)
  else $error("lup_top: port active in reset");
  // verilog_format: on
`endif

endmodule
