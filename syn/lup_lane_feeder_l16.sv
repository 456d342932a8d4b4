module lup_lane_feeder_l16
  import lup_pkg::*;
(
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

  lup_lane_feeder #(
    .Cfg(CfgL16)
  ) u_lane_feeder (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .job_ctx_i         (job_ctx_i),
    .job_start_i       (job_start_i),
    .kill_i            (kill_i),
    .stg_wr_valid_i    (stg_wr_valid_i),
    .stg_wr_addr_i     (stg_wr_addr_i),
    .stg_wr_data_i     (stg_wr_data_i),
    .stg_wr_ring_i     (stg_wr_ring_i),
    .stg_free_valid_o  (stg_free_valid_o),
    .stg_free_words_o  (stg_free_words_o),
    .hstg_free_valid_o (hstg_free_valid_o),
    .hstg_free_words_o (hstg_free_words_o),
    .seg_valid_i       (seg_valid_i),
    .seg_ready_o       (seg_ready_o),
    .seg_i             (seg_i),
    .hseg_valid_i      (hseg_valid_i),
    .hseg_ready_o      (hseg_ready_o),
    .hseg_i            (hseg_i),
    .bpu_done_i        (bpu_done_i),
    .half_ready_i      (half_ready_i),
    .llr_credit_valid_i(llr_credit_valid_i),
    .llr_credit_i      (llr_credit_i),
    .lane_o            (lane_o),
    .mx_o              (mx_o),
    .busy_o            (busy_o),
    .act_o             (act_o)
  );

endmodule
