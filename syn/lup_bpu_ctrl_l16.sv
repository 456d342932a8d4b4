module lup_bpu_ctrl_l16
  import lup_pkg::*;
  import lup_bpu_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          row_valid_i,
  input  logic                          row_first_i,
  input  logic                          row_last_i,
  input  logic                          w_free_i,
  input  logic                          terms_valid_i,
  input  logic       [UserCntWidth-1:0] units_i,
  output array_cmd_t                    cmd_o,
  output logic                          h_read_o,
  output logic       [ AntIdxWidth-1:0] h_addr_o,
  output logic                          z_read_o,
  output logic       [ AntIdxWidth-1:0] z_addr_o,
  output logic                          unit_read_o,
  output logic       [UserIdxWidth-1:0] unit_addr_o,
  output logic                          solve_o,
  output logic                          back_o,
  output logic                          done_o
);

  lup_bpu_ctrl u_ctrl (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .row_valid_i  (row_valid_i),
    .row_first_i  (row_first_i),
    .row_last_i   (row_last_i),
    .w_free_i     (w_free_i),
    .terms_valid_i(terms_valid_i),
    .units_i      (units_i),
    .cmd_o        (cmd_o),
    .h_read_o     (h_read_o),
    .h_addr_o     (h_addr_o),
    .z_read_o     (z_read_o),
    .z_addr_o     (z_addr_o),
    .unit_read_o  (unit_read_o),
    .unit_addr_o  (unit_addr_o),
    .solve_o      (solve_o),
    .back_o       (back_o),
    .done_o       (done_o)
  );

endmodule
