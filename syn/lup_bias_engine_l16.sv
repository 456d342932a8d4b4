module lup_bias_engine_l16
  import lup_pkg::*;
(
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  logic        [       Users-1:0] active_i,
  input  logic                           row_valid_i,
  input  logic                           row_first_i,
  input  logic                           row_last_i,
  input  user_vec_t                      w_i,
  input  user_vec_t                      h_i,
  output logic                           terms_valid_o,
  output user_terms_t                    terms_o,
  output logic        [UserCntWidth-1:0] sat_count_o
);

  lup_bias_engine u_bias (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .active_i     (active_i),
    .row_valid_i  (row_valid_i),
    .row_first_i  (row_first_i),
    .row_last_i   (row_last_i),
    .w_i          (w_i),
    .h_i          (h_i),
    .terms_valid_o(terms_valid_o),
    .terms_o      (terms_o),
    .sat_count_o  (sat_count_o)
  );

endmodule
