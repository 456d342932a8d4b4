module lup_ipu_lane_l16
  import lup_pkg::*;
  import lup_ipu_pkg::*;
(
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  logic                            s1_valid_i,
  input  logic                            s1_stride15_i,
  input  logic                            s1_pair_i,
  input  frame_blend_t                    s1_blend_i,
  input  user_vec_t    [        Bpus-1:0] s1_rows_i,
  input  term_t        [        Bpus-1:0] s1_terms_i,
  input  logic                            s2_valid_i,
  input  logic                            s3_valid_i,
  input  logic                            s3_eof_i,
  input  lane_mask_t                      s3_lane_mask_i,
  input  logic                            s4_term_valid_i,
  input  logic         [UserIdxWidth-1:0] s4_term_user_i,
  input  lane_mask_t                      s4_lane_mask_i,
  output user_vec_t    [       Lanes-1:0] w_o,
  output lane_terms_t                     terms_o
);

  lup_ipu_lane u_lane (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .s1_valid_i     (s1_valid_i),
    .s1_stride15_i  (s1_stride15_i),
    .s1_pair_i      (s1_pair_i),
    .s1_blend_i     (s1_blend_i),
    .s1_rows_i      (s1_rows_i),
    .s1_terms_i     (s1_terms_i),
    .s2_valid_i     (s2_valid_i),
    .s3_valid_i     (s3_valid_i),
    .s3_eof_i       (s3_eof_i),
    .s3_lane_mask_i (s3_lane_mask_i),
    .s4_term_valid_i(s4_term_valid_i),
    .s4_term_user_i (s4_term_user_i),
    .s4_lane_mask_i (s4_lane_mask_i),
    .w_o            (w_o),
    .terms_o        (terms_o)
  );

endmodule
