module lup_pic_walk_l16
  import lup_pkg::*;
(
  input  logic                                                                   clk_i,
  input  logic                                                                   rst_ni,
  input  job_ctx_array_t                                                         job_ctx_i,
  input  prior_beat_t                                                            prior_i,
  input  ipu_soft_t                                                              soft_i,
  input  logic                                                                   eq_done_i,
  input  frame_tag_t                                                             eq_tag_i,
  output logic                                                                   map_valid_o,
  output logic           [     QmWidth-1:0]                                      map_bits_o,
  output logic           [       Lanes-1:0][     SymbolBits-1:0][PriorWidth-1:0] map_prior_o,
  output logic                                                                   write_valid_o,
  output logic                                                                   write_bank_o,
  output logic           [UserIdxWidth-1:0]                                      write_user_o,
  output logic                                                                   step_valid_o,
  output logic                                                                   step_first_o,
  output logic                                                                   step_last_o,
  output logic           [UserIdxWidth-1:0]                                      step_user_o,
  output logic           [UserCntWidth-1:0]                                      step_users_o,
  output logic           [UserIdxWidth-1:0]                                      step_group_o,
  output logic                                                                   step_bank_o,
  output lane_mask_t                                                             lane_valid_o,
  output lane_interp_t   [       Lanes-1:0]                                      interp_o,
  output t_entry_t       [        Bpus-1:0][Users/WalkSteps-1:0]                 unit_t_o,
  output logic           [        Bpus-1:0][ NoiseTermWidth-1:0]                 unit_n_o,
  output logic                                                                   beat_valid_o,
  output slot_t                                                                  beat_slot_o,
  output logic           [UserIdxWidth-1:0]                                      beat_user_o
);

  lup_pic_walk #(
    .Cfg(CfgL16)
  ) u_walk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .job_ctx_i    (job_ctx_i),
    .prior_i      (prior_i),
    .soft_i       (soft_i),
    .eq_done_i    (eq_done_i),
    .eq_tag_i     (eq_tag_i),
    .map_valid_o  (map_valid_o),
    .map_bits_o   (map_bits_o),
    .map_prior_o  (map_prior_o),
    .write_valid_o(write_valid_o),
    .write_bank_o (write_bank_o),
    .write_user_o (write_user_o),
    .step_valid_o (step_valid_o),
    .step_first_o (step_first_o),
    .step_last_o  (step_last_o),
    .step_user_o  (step_user_o),
    .step_users_o (step_users_o),
    .step_group_o (step_group_o),
    .step_bank_o  (step_bank_o),
    .lane_valid_o (lane_valid_o),
    .interp_o     (interp_o),
    .unit_t_o     (unit_t_o),
    .unit_n_o     (unit_n_o),
    .beat_valid_o (beat_valid_o),
    .beat_slot_o  (beat_slot_o),
    .beat_user_o  (beat_user_o)
  );

endmodule
