module lup_bpu_buses_l16
  import lup_pkg::*;
  import lup_bpu_pkg::*;
(
  input  logic                                                 clk_i,
  input  logic                                                 rst_ni,
  input  array_cmd_t                                           cmd_i,
  input  user_vec_t                                            h_row_i,
  input  logic       [            Users-1:0]                   inj_valid_i,
  input  acc_vec_t                                             inj_i,
  // PE k = r (r + 1) / 2 + c of row r and column c
  output array_cmd_t [Users*(Users+1)/2-1:0]                   cmd_o,
  output user_vec_t                                            h_row_next_o,
  output user_vec_t                                            h_row_o,
  output logic       [            Users-1:0]                   inj_valid_o,
  output acc_vec_t                                             inj_o,
  // off-diagonal PE k = r (r - 1) / 2 + c below the diagonal
  input  cplx24_t    [Users*(Users-1)/2-1:0]                   entry_i,
  output cplx24_t    [            Users-1:0]                   lrow_next_o,
  output cplx24_t    [            Users-1:0]                   lrow_o,
  input  logic       [            Users-1:0][DiagSatWidth-1:0] diag_sat_i,
  input  logic       [Users*(Users-1)/2-1:0][  PeSatWidth-1:0] pair_sat_i,
  input  logic       [            Users-1:0]                   floored_i,
  output logic       [    SatCountWidth-1:0]                   sat_count_o,
  output logic       [     UserCntWidth-1:0]                   floor_count_o
);

  lup_bpu_buses u_buses (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cmd_i        (cmd_i),
    .h_row_i      (h_row_i),
    .inj_valid_i  (inj_valid_i),
    .inj_i        (inj_i),
    .cmd_o        (cmd_o),
    .h_row_next_o (h_row_next_o),
    .h_row_o      (h_row_o),
    .inj_valid_o  (inj_valid_o),
    .inj_o        (inj_o),
    .entry_i      (entry_i),
    .lrow_next_o  (lrow_next_o),
    .lrow_o       (lrow_o),
    .diag_sat_i   (diag_sat_i),
    .pair_sat_i   (pair_sat_i),
    .floored_i    (floored_i),
    .sat_count_o  (sat_count_o),
    .floor_count_o(floor_count_o)
  );

endmodule
