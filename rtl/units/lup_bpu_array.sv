module lup_bpu_array
  import lup_pkg::*;
  import lup_bpu_pkg::*;
(
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  array_cmd_t                     cmd_i,
  input  logic       [        Users-1:0] active_i,
  input  load_vec_t                      loading_i,
  input  logic       [ UserCntWidth-1:0] users_i,
  input  user_vec_t                      h_row_i,
  input  logic       [        Users-1:0] inj_valid_i,
  input  acc_vec_t                       inj_i,
  output logic       [        Users-1:0] out_valid_o,
  output user_vec_t                      out_o,
  output logic       [SatCountWidth-1:0] sat_count_o,
  output logic       [ UserCntWidth-1:0] floor_count_o,
  output floor_vec_t                     floor_add_o,
  output power_vec_t                     power_o
);

  localparam int unsigned Last = Users - 1;
  localparam int unsigned Pes = Users * (Users + 1) / 2;
  localparam int unsigned Pairs = Users * (Users - 1) / 2;

  // links, indexed [row][column], driven in the lower triangle only
  logic acc_valid[Users][Users];
  cplx24_t acc[Users][Users];
  cplx24_t pass[Users][Users];
  logic [RootWidth-1:0] root[Users];
  logic [Users-1:0] floored;
  cplx24_t chain[Users];
  cplx24_t chain_next[Users];
  logic [RootWidth-1:0] root_next[Users];

  // command pipelines, operand registers, row buses and event counts
  array_cmd_t [Pes-1:0] cmd_pe;
  user_vec_t h_row;
  user_vec_t h_row_q;
  logic [Users-1:0] inj_valid;
  acc_vec_t inj;
  cplx24_t [Pairs-1:0] entry;
  cplx24_t [Users-1:0] lrow_next;
  cplx24_t [Users-1:0] lrow_q;
  logic [Users-1:0][DiagSatWidth-1:0] diag_sat;
  logic [Pairs-1:0][PeSatWidth-1:0] pair_sat;

  lup_bpu_buses u_buses (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cmd_i        (cmd_i),
    .h_row_i      (h_row_i),
    .inj_valid_i  (inj_valid_i),
    .inj_i        (inj_i),
    .cmd_o        (cmd_pe),
    .h_row_next_o (h_row),
    .h_row_o      (h_row_q),
    .inj_valid_o  (inj_valid),
    .inj_o        (inj),
    .entry_i      (entry),
    .lrow_next_o  (lrow_next),
    .lrow_o       (lrow_q),
    .diag_sat_i   (diag_sat),
    .pair_sat_i   (pair_sat),
    .floored_i    (floored),
    .sat_count_o  (sat_count_o),
    .floor_count_o(floor_count_o)
  );

  // Operands of the off-diagonal PEs, a cycle ahead where they have operand registers: the
  // Gram row before its register, the row buses before theirs, and the diagonal's chain
  // output and root before theirs.
  user_vec_t h_row_offdiag;
  cplx24_t [Users-1:0] lrow_offdiag;
  logic [RootWidth-1:0] root_offdiag[Users];

  for (genvar r = 0; r < Users; r++) begin : g_offdiag_operands
    if (OperandStage) begin : g_ahead
      logic unused_current;

      assign h_row_offdiag[r] = h_row[r];
      assign lrow_offdiag[r] = lrow_next[r];
      assign root_offdiag[r] = root_next[r];
      assign pass[r][r] = chain_next[r];
      assign unused_current = ^{chain[r], root[r]};
    end else begin : g_current
      logic unused_next;

      assign h_row_offdiag[r] = h_row_q[r];
      assign lrow_offdiag[r] = lrow_q[r];
      assign root_offdiag[r] = root[r];
      assign pass[r][r] = chain[r];
      assign unused_next = ^{h_row[r], lrow_next[r], chain_next[r], root_next[r]};
    end
  end

  for (genvar r = 0; r < Users; r++) begin : g_row
    for (genvar c = 0; c < Users; c++) begin : g_col
      if (r == c) begin : g_diag
        lup_bpu_pe_diag u_pe (
          .clk_i           (clk_i),
          .rst_ni          (rst_ni),
          .row_i           (UserIdxWidth'(r)),
          .cmd_i           (cmd_pe[r*(r+1)/2+c]),
          .active_i        (active_i[r]),
          .loading_i       (loading_i[r]),
          .users_i         (users_i),
          .h_i             (h_row_q[r]),
          .lrow_i          (lrow_q[r]),
          .acc_valid_fwd_i (r == 0 ? inj_valid[0] : acc_valid[r][(r+Last)%Users]),
          .acc_fwd_i       (r == 0 ? inj[0] : acc[r][(r+Last)%Users]),
          .acc_valid_back_i(r == Last ? inj_valid[0] : acc_valid[(r+1)%Users][r]),
          .acc_back_i      (r == Last ? inj[0] : acc[(r+1)%Users][r]),
          .chain_o         (chain[r]),
          .chain_next_o    (chain_next[r]),
          .out_valid_o     (out_valid_o[r]),
          .out_o           (out_o[r]),
          .root_o          (root[r]),
          .root_next_o     (root_next[r]),
          .sat_o           (diag_sat[r]),
          .floor_o         (floored[r]),
          .floor_add_o     (floor_add_o[r]),
          .power_o         (power_o[r])
        );
        assign acc_valid[r][c] = 1'b0;
        assign acc[r][c] = '0;
      end else if (r > c) begin : g_offdiag
        lup_bpu_pe_offdiag u_pe (
          .clk_i           (clk_i),
          .rst_ni          (rst_ni),
          .row_i           (UserIdxWidth'(r)),
          .col_i           (UserIdxWidth'(c)),
          .cmd_i           (cmd_pe[r*(r+1)/2+c]),
          .active_i        (active_i[r]),
          .h_row_i         (h_row_offdiag[r]),
          .h_col_i         (h_row_offdiag[c]),
          .root_i          (root_offdiag[c]),
          .lrow_self_i     (lrow_offdiag[r]),
          .lrow_col_i      (lrow_offdiag[c]),
          .acc_valid_fwd_i (c == 0 ? inj_valid[r] : acc_valid[r][(c+Last)%Users]),
          .acc_fwd_i       (c == 0 ? inj[r] : acc[r][(c+Last)%Users]),
          .acc_valid_back_i(r == Last ? inj_valid[Last-c] : acc_valid[(r+1)%Users][c]),
          .acc_back_i      (r == Last ? inj[Last-c] : acc[(r+1)%Users][c]),
          .pass_fwd_i      (pass[(r+Last)%Users][c]),
          .pass_back_i     (pass[r][(c+1)%Users]),
          .acc_valid_o     (acc_valid[r][c]),
          .acc_o           (acc[r][c]),
          .pass_o          (pass[r][c]),
          .a_o             (entry[r*(r-1)/2+c]),
          .sat_o           (pair_sat[r*(r-1)/2+c])
        );
      end else begin : g_none
        assign acc_valid[r][c] = 1'b0;
        assign acc[r][c] = '0;
        assign pass[r][c] = '0;
      end
    end
  end

endmodule
