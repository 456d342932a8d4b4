module lup_eq_lane_l16
  import lup_pkg::*;
(
  input  logic           clk_i,
  input  logic           rst_ni,
  input  job_ctx_array_t job_ctx_i,
  input  logic           valid_i,
  input  logic           sof_i,
  input  logic           eof_i,
  input  frame_tag_t     tag_i,
  input  cplx16_t        y_i,
  input  user_vec_t      w_i,
  input  user_terms_t    terms_i,
  input  logic           eoj_i,
  input  slot_t          eoj_slot_i,
  output logic           done_o,
  output frame_tag_t     tag_o,
  output user_vec_t      x_o,
  output user_terms_t    terms_o,
  output logic           eoj_o,
  output slot_t          eoj_slot_o,
  output stat_inc_t      stat_o
);

  lup_eq_lane #(
    .Cfg(CfgL16)
  ) u_eq_lane (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .job_ctx_i (job_ctx_i),
    .valid_i   (valid_i),
    .sof_i     (sof_i),
    .eof_i     (eof_i),
    .tag_i     (tag_i),
    .y_i       (y_i),
    .w_i       (w_i),
    .terms_i   (terms_i),
    .eoj_i     (eoj_i),
    .eoj_slot_i(eoj_slot_i),
    .done_o    (done_o),
    .tag_o     (tag_o),
    .x_o       (x_o),
    .terms_o   (terms_o),
    .eoj_o     (eoj_o),
    .eoj_slot_o(eoj_slot_o),
    .stat_o    (stat_o)
  );

endmodule
