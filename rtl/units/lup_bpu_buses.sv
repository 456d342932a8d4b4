module lup_bpu_buses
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

  // PE inputs, through the input stage where the build has one
  user_vec_t h_row;
  logic [Users-1:0][UserIdxWidth-1:0] column_row;

  if (ArrayInStages > 0) begin : g_in_stage
    user_vec_t h_row_q;
    logic [Users-1:0] inj_valid_q;
    acc_vec_t inj_q;

    // One command copy for each group of up to four PEs in a row. Every PE decodes its
    // selects from the copy, and a copy per row would leave one gate driving about 90 registers.
    for (genvar r = 0; r < Users; r++) begin : g_cmd_row
      localparam int unsigned Groups = r / CmdGroupSize + 1;

      (* keep = "true" *) array_cmd_t [Groups-1:0] cmd_group_q;
      (* keep = "true" *) logic [UserIdxWidth-1:0] column_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          for (int g = 0; g < Groups; g++) begin
            cmd_group_q[g] <= '{mul_op: MulNone, default: '0};
          end
          column_q <= '0;
        end else begin
          cmd_group_q <= {Groups{cmd_i}};
          column_q <= cmd_group_q[0].column;
        end
      end

      assign column_row[r] = column_q;

      for (genvar c = 0; c <= r; c++) begin : g_cmd_col
        assign cmd_o[r*(r+1)/2+c] = cmd_group_q[c/CmdGroupSize];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        inj_valid_q <= '0;
      end else begin
        inj_valid_q <= inj_valid_i;
      end
    end

    always_ff @(posedge clk_i) begin
      h_row_q <= h_row_i;
      inj_q   <= inj_i;
    end

    assign h_row = h_row_q;
    assign inj_valid_o = inj_valid_q;
    assign inj_o = inj_q;
  end else begin : g_no_stage
    logic [UserIdxWidth-1:0] column_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        column_q <= '0;
      end else begin
        column_q <= cmd_i.column;
      end
    end

    assign cmd_o = {(Users * (Users + 1) / 2) {cmd_i}};
    assign h_row = h_row_i;
    assign inj_valid_o = inj_valid_i;
    assign inj_o = inj_i;
    assign column_row = {Users{column_q}};
  end

  // the PEs register the command, so the Gram row and the row-bus column follow it
  user_vec_t h_row_q;

  always_ff @(posedge clk_i) begin
    h_row_q <= h_row;
  end

  assign h_row_next_o = h_row;
  assign h_row_o = h_row_q;

  // row buses: column j of L, registered; the diagonal and the entries above it read as 0
  cplx24_t [Users-1:0] lrow_next;
  cplx24_t [Users-1:0] lrow_q;

  always_comb begin
    for (int r = 0; r < Users; r++) begin
      lrow_next[r] = '0;
      for (int c = 0; c < r; c++) begin
        if (column_row[r] == UserIdxWidth'(c)) begin
          lrow_next[r] = entry_i[r*(r-1)/2+c];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    lrow_q <= lrow_next;
  end

  assign lrow_next_o = lrow_next;
  assign lrow_o = lrow_q;

  // event counts
  logic [Users-1:0][RowSatWidth-1:0] row_sat;
  logic [Users-1:0][RowSatWidth-1:0] row_sat_q;
  logic [Users-1:0] floored_q;
  logic [SatCountWidth-1:0] sat_total;

  always_comb begin
    row_sat = '0;
    for (int r = 0; r < Users; r++) begin
      for (int c = 0; c < r; c++) begin
        row_sat[r] += RowSatWidth'(pair_sat_i[r*(r-1)/2+c]);
      end
      row_sat[r] += RowSatWidth'(diag_sat_i[r]);
    end
    sat_total = '0;
    for (int r = 0; r < Users; r++) begin
      sat_total += SatCountWidth'(row_sat_q[r]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_sat_q <= '0;
      floored_q <= '0;
      sat_count_o <= '0;
      floor_count_o <= '0;
    end else begin
      row_sat_q <= row_sat;
      floored_q <= floored_i;
      sat_count_o <= sat_total;
      floor_count_o <= UserCntWidth'($countones(floored_q));
    end
  end

  // assertions
  one_pivot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(floored_i));

endmodule
