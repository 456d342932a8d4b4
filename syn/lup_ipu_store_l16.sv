module lup_ipu_store_l16
  import lup_pkg::*;
  import lup_ipu_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic        [      Slots-1:0] kill_i,
  input  unit_idx_t                     unit_i,
  input  bpu_out_t                      bpu_i,
  input  logic                          in_valid_i,
  input  logic                          in_sof_i,
  input  logic                          in_eof_i,
  input  frame_tag_t                    in_tag_i,
  input  logic                          in_eoj_i,
  input  slot_t                         in_eoj_slot_i,
  input  logic        [AntIdxWidth-1:0] row_q_i,
  input  logic                          s3_valid_i,
  input  logic                          s3_eof_i,
  input  frame_kind_e                   s3_kind_i,
  input  logic                          frame_pending_i,
  output logic                          w_free_o,
  output bpu_halves_t                   half_ready_o,
  output logic        [      Slots-1:0] held_o,
  output user_vec_t                     row_o,
  output term_t                         term_o,
  output soft_store_t                   soft_o
);

  lup_ipu_store u_store (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .kill_i         (kill_i),
    .unit_i         (unit_i),
    .bpu_i          (bpu_i),
    .in_valid_i     (in_valid_i),
    .in_sof_i       (in_sof_i),
    .in_eof_i       (in_eof_i),
    .in_tag_i       (in_tag_i),
    .in_eoj_i       (in_eoj_i),
    .in_eoj_slot_i  (in_eoj_slot_i),
    .row_q_i        (row_q_i),
    .s3_valid_i     (s3_valid_i),
    .s3_eof_i       (s3_eof_i),
    .s3_kind_i      (s3_kind_i),
    .frame_pending_i(frame_pending_i),
    .w_free_o       (w_free_o),
    .half_ready_o   (half_ready_o),
    .held_o         (held_o),
    .row_o          (row_o),
    .term_o         (term_o),
    .soft_o         (soft_o)
  );

endmodule
