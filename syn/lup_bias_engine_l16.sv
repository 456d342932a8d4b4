module lup_bias_engine_l16
  import lup_pkg::*;
(
  input  logic                                       clk_i,
  input  logic                                       rst_ni,
  input  logic                    [       Users-1:0] active_i,
  input  logic                    [       Users-1:0] column_active_i,
  input  logic                                       row_valid_i,
  input  logic                                       row_first_i,
  input  logic                                       row_last_i,
  input  user_vec_t                                  w_i,
  input  user_vec_t                                  h_i,
  input  logic                                       soft_i,
  input  logic                    [  NoiseWidth-1:0] noise_i,
  input  logic                                       unit_valid_i,
  input  logic                    [UserIdxWidth-1:0] unit_index_i,
  input  logic                                       unit_last_i,
  input  lup_bpu_pkg::power_vec_t                    power_i,
  input  logic                    [       Users-1:0] floored_i,
  output logic                                       terms_valid_o,
  output user_terms_t                                terms_o,
  output soft_terms_t                                soft_terms_o,
  output logic                    [  UserCntWidth:0] sat_count_o
);

  lup_bias_engine u_bias (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .active_i       (active_i),
    .column_active_i(column_active_i),
    .row_valid_i    (row_valid_i),
    .row_first_i    (row_first_i),
    .row_last_i     (row_last_i),
    .w_i            (w_i),
    .h_i            (h_i),
    .soft_i         (soft_i),
    .noise_i        (noise_i),
    .unit_valid_i   (unit_valid_i),
    .unit_index_i   (unit_index_i),
    .unit_last_i    (unit_last_i),
    .power_i        (power_i),
    .floored_i      (floored_i),
    .terms_valid_o  (terms_valid_o),
    .terms_o        (terms_o),
    .soft_terms_o   (soft_terms_o),
    .sat_count_o    (sat_count_o)
  );

endmodule
