module lup_bpu_pe_diag
  import lup_pkg::*;
  import lup_bpu_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic       [UserIdxWidth-1:0] row_i,
  input  array_cmd_t                    cmd_i,
  input  logic                          active_i,
  input  logic       [   LoadWidth-1:0] loading_i,
  input  logic       [UserCntWidth-1:0] users_i,
  input  cplx16_t                       h_i,
  input  cplx24_t                       lrow_i,
  input  logic                          acc_valid_fwd_i,
  input  cplx24_t                       acc_fwd_i,
  input  logic                          acc_valid_back_i,
  input  cplx24_t                       acc_back_i,
  output cplx24_t                       chain_o,
  output cplx24_t                       chain_next_o,
  output logic                          out_valid_o,
  output cplx16_t                       out_o,
  output logic       [   RootWidth-1:0] root_o,
  output logic       [   RootWidth-1:0] root_next_o,
  output logic       [DiagSatWidth-1:0] sat_o,
  output logic                          floor_o,
  output logic       [    AccWidth-1:0] floor_add_o,
  output logic       [  PowerWidth-1:0] power_o
);

  localparam int unsigned Parts = 2;

  typedef logic signed [XWidth-1:0] x_t;
  typedef logic signed [YWidth-1:0] y_t;
  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic signed [DiagGramWidth-1:0] gram_t;
  typedef logic signed [PartLoWidth-1:0] part_lo_t;
  typedef logic signed [PartHiWidth-1:0] part_hi_t;

  // Own copy of the command, with its decoded selects registered once for each half of an
  // operand. The copies are kept apart in synthesis, so no select net fans out across the PE.
  localparam int unsigned Halves = 2;
  localparam int unsigned HalfX = (XWidth + 1) / Halves;
  localparam int unsigned GramCopies = 4;
  localparam int unsigned GramSlice = (DiagGramWidth + GramCopies - 1) / GramCopies;
  localparam int unsigned PairCopies = 4;
  localparam int unsigned PairSlice = (SumWidth + PairCopies - 1) / PairCopies;

  array_cmd_t cmd;
  (* keep = "true" *) logic [Parts-1:0][Halves-1:0] x_gram_q;
  (* keep = "true" *) logic [Parts-1:0][Halves-1:0] x_update_q;
  (* keep = "true" *) logic [Parts-1:0][Halves-1:0] x_back_q;
  (* keep = "true" *) logic [Parts-1:0][Halves-1:0] y_gram_q;
  (* keep = "true" *) logic [Parts-1:0][Halves-1:0] y_update_q;
  (* keep = "true" *) logic [1:0] chain_sel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd <= '{mul_op: MulNone, default: '0};
      x_gram_q <= '0;
      x_update_q <= '0;
      x_back_q <= '0;
      y_gram_q <= '0;
      y_update_q <= '0;
      chain_sel_q <= '0;
    end else begin
      cmd <= cmd_i;
      x_gram_q <= {(Parts * Halves) {cmd_i.mul_op == MulGram}};
      x_update_q <= {(Parts * Halves) {cmd_i.mul_op == MulUpdate}};
      x_back_q <= {(Parts * Halves) {cmd_i.back}};
      y_gram_q <= {(Parts * Halves) {cmd_i.mul_op == MulGram}};
      y_update_q <= {(Parts * Halves) {cmd_i.mul_op == MulUpdate}};
      chain_sel_q <= {2{cmd_i.back}};
    end
  end

  logic own_column;
  logic later_column;
  logic acc_valid;
  logic unused_cmd;

  assign unused_cmd = cmd.noise;

  assign own_column = cmd.column == row_i;
  assign later_column = cmd.column < row_i;

  assign acc_valid = cmd.back ? acc_valid_back_i : acc_valid_fwd_i;

  // Operand select: part 0 takes the real parts, part 1 the imaginary parts. The low half of y
  // feeds the low product.
  x_t [Parts-1:0] x_part;
  y_t [Parts-1:0] y_part;
  logic pair;
  sum_t rnd;

  always_comb begin
    for (int p = 0; p < Parts; p++) begin
      x_t [Halves-1:0] x_pick;
      y_t [Halves-1:0] y_pick;
      for (int h = 0; h < Halves; h++) begin
        if (x_gram_q[p][h]) begin
          x_pick[h] = XWidth'(p == 0 ? h_i.re : h_i.im);
        end else if (x_update_q[p][h]) begin
          x_pick[h] = XWidth'(p == 0 ? lrow_i.re : lrow_i.im);
        end else if (x_back_q[p][h]) begin
          x_pick[h] = XWidth'(p == 0 ? acc_back_i.re : acc_back_i.im);
        end else begin
          x_pick[h] = XWidth'(p == 0 ? acc_fwd_i.re : acc_fwd_i.im);
        end
        if (y_gram_q[p][h]) begin
          y_pick[h] = YWidth'(p == 0 ? h_i.re : h_i.im);
        end else if (y_update_q[p][h]) begin
          y_pick[h] = YWidth'(p == 0 ? lrow_i.re : lrow_i.im);
        end else begin
          y_pick[h] = YWidth'({1'b0, root_o});
        end
      end
      for (int b = 0; b < XWidth; b++) begin
        x_part[p][b] = x_pick[b/HalfX][b];
      end
      for (int b = 0; b < YWidth; b++) begin
        y_part[p][b] = b < SplitWidth ? y_pick[0][b] : y_pick[1][b];
      end
    end
  end

  always_comb begin
    pair = 1'b0;
    rnd  = cmd.back ? sum_t'(1) <<< (ShiftRootBack - 1) : sum_t'(1) <<< (ShiftRoot - 1);
    unique case (cmd.mul_op)
      MulGram: begin
        pair = 1'b1;
        rnd  = '0;
      end
      MulUpdate: begin
        pair = 1'b1;
        rnd  = sum_t'(1) <<< (ShiftUpdate - 1);
      end
      default: begin
      end
    endcase
  end

  // partial products
  part_lo_t [Parts-1:0] part_lo_q;
  part_hi_t [Parts-1:0] part_hi_q;
  logic pair_q;
  sum_t rnd_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < Parts; p++) begin
      part_lo_q[p] <= signed'(x_part[p]) * signed'({1'b0, y_part[p][SplitWidth-1:0]});
      part_hi_q[p] <= signed'(x_part[p]) * signed'(y_part[p][YWidth-1:SplitWidth]);
    end
    pair_q <= pair;
    rnd_q  <= rnd;
  end

  // full products, then the sums
  localparam int unsigned Stages = MulLatency - 1;

  sum_t [Parts-1:0] prod_q;
  (* keep = "true" *) logic [PairCopies-1:0] pair_q2;
  sum_t rnd_q2;
  sum_t pair_term;
  sum_t sum_a_q;
  sum_t sum_b_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < Parts; p++) begin
      prod_q[p] <= sum_t'(signed'(part_lo_q[p])) + (sum_t'(signed'(part_hi_q[p])) <<< SplitWidth);
    end
    pair_q2 <= {PairCopies{pair_q}};
    rnd_q2  <= rnd_q;
    sum_a_q <= prod_q[0] + pair_term + rnd_q2;
    sum_b_q <= prod_q[1] + rnd_q2;
  end

  always_comb begin
    for (int b = 0; b < SumWidth; b++) begin
      pair_term[b] = prod_q[1][b] && pair_q2[b/PairSlice];
    end
  end

  // consumers
  mul_op_e op_q[Stages];
  logic [Stages-1:0] first_q;
  logic [Stages-1:0] later_q;
  mul_op_e op_last;
  mul_op_e op_ahead;
  (* keep = "true" *) logic [GramCopies-1:0] gram_add_q;
  (* keep = "true" *) logic [GramCopies-1:0] gram_clear_q;
  (* keep = "true" *) logic [GramCopies-1:0] noise_add_q;
  logic update_q;

  assign op_ahead = op_q[Stages-2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Stages; s++) begin
        op_q[s] <= MulNone;
      end
      first_q <= '0;
      later_q <= '0;
      gram_add_q <= '0;
      gram_clear_q <= '0;
      noise_add_q <= '0;
      update_q <= 1'b0;
    end else begin
      op_q[0] <= cmd.mul_op;
      for (int s = 1; s < Stages; s++) begin
        op_q[s] <= op_q[s-1];
      end
      first_q <= {first_q[Stages-2:0], cmd.gram_first};
      later_q <= {later_q[Stages-2:0], later_column};
      gram_add_q <= {GramCopies{op_ahead == MulGram}};
      gram_clear_q <= {GramCopies{op_ahead == MulGram && first_q[Stages-2]}};
      noise_add_q <= {GramCopies{cmd_i.noise && op_ahead != MulGram}};
      update_q <= op_ahead == MulUpdate && later_q[Stages-2];
    end
  end

  assign op_last = op_q[Stages-1];

  // Gram accumulator and loading, written every cycle, with cleared or masked words adding zero
  gram_t gram_q;
  gram_t gram_keep;
  gram_t gram_term;
  gram_t loading_term;
  gram_t loading_round_q;

  always_comb begin
    for (int b = 0; b < DiagGramWidth; b++) begin
      gram_keep[b] = gram_q[b] && !gram_clear_q[b/GramSlice];
      gram_term[b] = sum_a_q[b] && gram_add_q[b/GramSlice];
    end
    for (int b = 0; b < DiagGramWidth; b++) begin
      loading_term[b] = loading_round_q[b] && noise_add_q[b/GramSlice];
    end
  end

  // The loading of an active column plus the rounding constant of the conversion, registered
  // ahead. The Gram diagonal and a loading up to 2^40 need two more bits than the Gram.
  always_ff @(posedge clk_i) begin
    loading_round_q <= (active_i ? DiagGramWidth'(loading_i) : '0) + DiagGramWidth'(1 << (ShiftGram - 1));
    gram_q <= gram_keep + gram_term + loading_term;
  end

  // pivot
  logic signed [AccWidth-1:0] pivot_q;
  logic update_en;
  sum_t load_value;
  sum_t update_value;
  logic signed [DiffWidth-1:0] update_diff;

  assign update_en = update_q;
  assign load_value = sum_t'(gram_q) >>> ShiftGram;
  assign update_diff = DiffWidth'(pivot_q) - DiffWidth'(sum_a_q >>> ShiftUpdate);
  assign update_value = sum_t'(update_diff);

  acc_sat_t load_sat;
  acc_sat_t update_sat;

  // converted a cycle ahead of the load command
  always_ff @(posedge clk_i) begin
    load_sat <= acc_sat(load_value);
  end

  assign update_sat = acc_sat(update_value);

  always_ff @(posedge clk_i) begin
    if (cmd.load) begin
      pivot_q <= active_i ? load_sat.value : AccWidth'(UnitDiag);
    end else if (update_en) begin
      pivot_q <= update_sat.value;
    end
  end

  // reciprocal square root of the floored pivot
  logic pivot_start;
  logic floored;
  logic [AccWidth-2:0] pivot_floored;
  logic root_valid;
  logic [RootWidth-1:0] root;

  assign pivot_start = cmd.pivot && own_column;
  assign floored = pivot_q < signed'(AccWidth'(PivotFloor));
  assign pivot_floored = floored ? (AccWidth - 1)'(PivotFloor) : pivot_q[AccWidth-2:0];

  lup_bpu_rsqrt #(
    .PivotWidth(AccWidth),
    .RootWidth (RootWidth)
  ) u_rsqrt (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (pivot_start),
    .pivot_i    (pivot_floored),
    .out_valid_o(root_valid),
    .root_o     (root)
  );

  always_ff @(posedge clk_i) begin
    if (root_valid) begin
      root_o <= root;
    end
  end

  // what the floor added to the pivot, u24
  always_ff @(posedge clk_i) begin
    if (pivot_start) begin
      floor_add_o <= floored ? AccWidth'(PivotFloor) - pivot_q : '0;
    end
  end

  // the root a cycle ahead, for operand registers outside the PE
  assign root_next_o = root_valid ? root : root_o;

  // solve: z = sat_s(rs(acc r, 24), 16) forward, w = sat_s(rs(acc r, 17), 24) back
  logic [Stages-1:0] solve_valid_q;
  logic solve_en;
  sample_sat_t z_sat_re;
  sample_sat_t z_sat_im;
  acc_sat_t w_sat_re;
  acc_sat_t w_sat_im;
  logic chain_valid_q;
  (* keep = "true" *) logic [1:0] chain_back_q;

  assign solve_en = solve_valid_q[Stages-1] && op_last == MulSolve;
  assign z_sat_re = sample_sat(sum_a_q >>> ShiftRoot);
  assign z_sat_im = sample_sat(sum_b_q >>> ShiftRoot);
  assign w_sat_re = acc_sat(sum_a_q >>> ShiftRootBack);
  assign w_sat_im = acc_sat(sum_b_q >>> ShiftRootBack);

  assign chain_next_o.re = chain_sel_q[0] ? w_sat_re.value : AccWidth'(z_sat_re.value);
  assign chain_next_o.im = chain_sel_q[1] ? w_sat_im.value : AccWidth'(z_sat_im.value);

  always_ff @(posedge clk_i) begin
    chain_o <= chain_next_o;
  end

  // rows out of the PE in this phase, the unit columns after the antenna rows
  logic [RowCountWidth-1:0] rows_q;
  logic unit_row;
  logic [UserIdxWidth-1:0] unit_index;
  logic t_counted;
  logic power_taken;

  assign unit_row = chain_back_q[0] && rows_q >= RowCountWidth'(Antennas);
  assign unit_index = UserIdxWidth'(rows_q - RowCountWidth'(Antennas));
  assign t_counted = UserCntWidth'(row_i) < users_i && UserCntWidth'(unit_index) < users_i &&
      unit_index != row_i;
  assign power_taken = chain_valid_q && unit_row && UserCntWidth'(unit_index) >= users_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_q <= '0;
    end else if (cmd.mul_op != MulSolve) begin
      rows_q <= '0;
    end else if (chain_valid_q) begin
      rows_q <= rows_q + RowCountWidth'(1);
    end
  end

  // stored entry, W = sat_s(rs(w, 6), 16) back, T = sat_s(rs(-w, 8), 16) of a unit column, z
  // as it is forward
  sample_sat_t out_sat_re;
  sample_sat_t out_sat_im;
  sample_sat_t t_sat_re;
  sample_sat_t t_sat_im;
  logic [DiagSatWidth-1:0] out_sat_d;

  assign out_sat_re = sample_sat((sum_t'(chain_o.re) + sum_t'(1 << (ShiftW - 1))) >>> ShiftW);
  assign out_sat_im = sample_sat((sum_t'(chain_o.im) + sum_t'(1 << (ShiftW - 1))) >>> ShiftW);
  assign t_sat_re   = sample_sat((sum_t'(1 << (ShiftT - 1)) - sum_t'(chain_o.re)) >>> ShiftT);
  assign t_sat_im   = sample_sat((sum_t'(1 << (ShiftT - 1)) - sum_t'(chain_o.im)) >>> ShiftT);

  always_comb begin
    out_sat_d = '0;
    if (chain_valid_q && unit_row && t_counted) begin
      out_sat_d = DiagSatWidth'(t_sat_re.event_flag) + DiagSatWidth'(t_sat_im.event_flag);
    end else if (chain_valid_q && chain_back_q[0] && !unit_row && active_i) begin
      out_sat_d = DiagSatWidth'(out_sat_re.event_flag) + DiagSatWidth'(out_sat_im.event_flag);
    end
  end

  always_ff @(posedge clk_i) begin
    if (unit_row) begin
      out_o.re <= t_sat_re.value;
      out_o.im <= t_sat_im.value;
    end else begin
      out_o.re <= chain_back_q[0] ? out_sat_re.value : chain_o.re[SampleWidth-1:0];
      out_o.im <= chain_back_q[1] ? out_sat_im.value : chain_o.im[SampleWidth-1:0];
    end
  end

  // power of the interference columns' unit columns, each square over two stages
  localparam int unsigned SquareSplit = 12;
  localparam int unsigned SquareWidth = 2 * AccWidth - 1;

  typedef logic signed [SquareWidth+1:0] square_t;

  logic signed [AccWidth+SquareSplit:0] square_lo_q[Parts];
  logic signed [2*AccWidth-SquareSplit-1:0] square_hi_q[Parts];
  square_t square_q[Parts];
  square_t square_sum_q;
  logic [2:0] power_valid_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < Parts; p++) begin
      logic signed [AccWidth-1:0] part;
      part = p == 0 ? chain_o.re : chain_o.im;
      square_lo_q[p] <= part * signed'({1'b0, part[SquareSplit-1:0]});
      square_hi_q[p] <= part * signed'(part[AccWidth-1:SquareSplit]);
      square_q[p] <= square_t'(square_lo_q[p]) + (square_t'(square_hi_q[p]) <<< SquareSplit);
    end
    square_sum_q <= square_q[0] + square_q[1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_valid_q <= '0;
      power_o <= '0;
    end else begin
      power_valid_q <= {power_valid_q[1:0], power_taken};
      if (!cmd.back) begin
        power_o <= '0;
      end else if (power_valid_q[2]) begin
        power_o <= power_o + PowerWidth'(square_sum_q);
      end
    end
  end

  // events of active users
  logic [DiagSatWidth-1:0] sat_d;

  always_comb begin
    sat_d = '0;
    if (active_i) begin
      if (cmd.load) begin
        sat_d = DiagSatWidth'(load_sat.event_flag);
      end else if (update_en) begin
        sat_d = DiagSatWidth'(update_sat.event_flag);
      end else if (solve_en && cmd.back) begin
        sat_d = DiagSatWidth'(w_sat_re.event_flag) + DiagSatWidth'(w_sat_im.event_flag);
      end else if (solve_en) begin
        sat_d = DiagSatWidth'(z_sat_re.event_flag) + DiagSatWidth'(z_sat_im.event_flag);
      end
    end
    sat_d += out_sat_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      solve_valid_q <= '0;
      chain_valid_q <= 1'b0;
      chain_back_q <= '0;
      out_valid_o <= 1'b0;
      sat_o <= '0;
      floor_o <= 1'b0;
    end else begin
      solve_valid_q <= {solve_valid_q[Stages-2:0], acc_valid && cmd.mul_op == MulSolve};
      chain_valid_q <= solve_en;
      chain_back_q <= {2{cmd.back}};
      out_valid_o <= chain_valid_q;
      sat_o <= sat_d;
      floor_o <= pivot_start && floored && active_i;
    end
  end

  // assertions
  pivot_positive_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pivot_start |-> pivot_floored >= (AccWidth - 1)'(PivotFloor));

  root_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) root_valid |=> !$isunknown(
      root_o
  ) && root_o != '0);

  copies_equal_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (&x_gram_q || !(|x_gram_q)) && (&x_back_q || !(|x_back_q)) && chain_sel_q[0] == cmd.back &&
    (&gram_add_q || !(|gram_add_q)) && (&pair_q2 || !(|pair_q2)) && chain_back_q[0] == chain_back_q[1]);

  padded_unfloored_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pivot_start && !active_i |-> !floored);

  position_fixed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(row_i) && $stable(row_i));

endmodule
