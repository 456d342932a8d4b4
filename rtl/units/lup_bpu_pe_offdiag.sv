module lup_bpu_pe_offdiag
  import lup_pkg::*;
  import lup_bpu_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic       [UserIdxWidth-1:0] row_i,
  input  logic       [UserIdxWidth-1:0] col_i,
  input  array_cmd_t                    cmd_i,
  input  logic                          active_i,
  input  cplx16_t                       h_row_i,
  input  cplx16_t                       h_col_i,
  input  logic       [   RootWidth-1:0] root_i,
  input  cplx24_t                       lrow_self_i,
  input  cplx24_t                       lrow_col_i,
  input  logic                          acc_valid_fwd_i,
  input  cplx24_t                       acc_fwd_i,
  input  logic                          acc_valid_back_i,
  input  cplx24_t                       acc_back_i,
  input  cplx24_t                       pass_fwd_i,
  input  cplx24_t                       pass_back_i,
  output logic                          acc_valid_o,
  output cplx24_t                       acc_o,
  output cplx24_t                       pass_o,
  output cplx24_t                       a_o,
  output logic       [  PeSatWidth-1:0] sat_o
);

  localparam int unsigned Parts = 4;
  localparam int unsigned PartRr = 0;
  localparam int unsigned PartIi = 1;
  localparam int unsigned PartRi = 2;
  localparam int unsigned PartIr = 3;

  typedef logic signed [XWidth-1:0] x_t;
  typedef logic signed [YWidth-1:0] y_t;
  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic signed [GramWidth-1:0] gram_t;
  typedef logic signed [PartLoWidth-1:0] part_lo_t;
  typedef logic signed [PartHiWidth-1:0] part_hi_t;

  // copies of the consumers' selects, the shifts' for each half of a word
  localparam int unsigned Halves = 2;
  localparam int unsigned HalfGram = GramWidth / Halves;
  localparam int unsigned HalfDiff = DiffWidth / Halves;
  localparam int unsigned SelBaseRe = 0;
  localparam int unsigned SelBaseIm = 1;
  localparam int unsigned SelShiftRe = 2;
  localparam int unsigned SelShiftIm = 3;
  localparam int unsigned SelShiftReHi = 4;
  localparam int unsigned SelShiftImHi = 5;
  localparam int unsigned SelCopies = 6;

  // own copy of the command
  array_cmd_t cmd;
  (* keep = "true" *) logic [1:0] load_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd <= '{mul_op: MulNone, default: '0};
      load_q <= '0;
    end else begin
      cmd <= cmd_i;
      load_q <= {2{cmd_i.load}};
    end
  end

  // radix-4 Booth digits of a half of y, from the lowest
  localparam int unsigned HalfWidth = SplitWidth + 1;
  localparam int unsigned BoothDigits = HalfWidth / 2;
  localparam int unsigned PickWidth = XWidth + 2;

  function automatic booth_t [BoothDigits-1:0] booth_digits(input logic [HalfWidth-1:0] half);
    booth_t [BoothDigits-1:0] digits;
    logic [HalfWidth:0] bits;
    bits = {half, 1'b0};
    for (int k = 0; k < BoothDigits; k++) begin
      digits[k] = booth_digit(bits[2*k+:3]);
    end
    return digits;
  endfunction

  // the sum of the digits' multiples of x, each complemented and corrected where negative
  function automatic part_lo_t booth_product(input x_t x, input booth_t [BoothDigits-1:0] digits);
    part_lo_t total;
    total = '0;
    for (int k = 0; k < BoothDigits; k++) begin
      logic signed [PickWidth-1:0] pick;
      pick = digits[k].one ? PickWidth'(x) : digits[k].two ? PickWidth'(x) <<< 1 : '0;
      if (digits[k].neg) begin
        pick = ~pick;
      end
      total += (part_lo_t'(pick) <<< (2 * k)) + (part_lo_t'(digits[k].neg) << (2 * k));
    end
    return total;
  endfunction

  // operand select and partial products
  part_lo_t [Parts-1:0] part_lo_q;
  part_hi_t [Parts-1:0] part_hi_q;
  logic [Parts-1:0] neg;
  sum_t rnd_re;
  sum_t rnd_im;
  logic own_column;
  logic later_column;
  logic unused_cmd;

  assign own_column   = cmd.column == col_i;
  assign later_column = cmd.column < col_i;
  assign unused_cmd   = cmd.pivot ^ cmd.noise;

  if (OperandStage) begin : g_operand_stage
    // The operands and the command arrive a cycle ahead of the multiply. x is registered once
    // for each multiplier, and y as the radix-4 Booth digits of its two halves, so that the
    // multiply starts from registers that drive few pins each. The entry itself does not
    // change in the cycle before a scale or a solve reads it.
    (* keep = "true" *) x_t [Parts-1:0] x_q;
    (* keep = "true" *) x_t [Parts-1:0] x_hi_q;
    (* keep = "true" *) booth_t [Parts-1:0][BoothDigits-1:0] digit_lo_q;
    (* keep = "true" *) booth_t [Parts-1:0][BoothDigits-1:0] digit_hi_q;
    y_t [Parts-1:0] y_sel;
    cplx24_t pass_in;
    logic take_gram;
    logic take_update;
    logic take_scale;

    assign take_gram   = cmd_i.mul_op == MulGram;
    assign take_update = cmd_i.mul_op == MulUpdate;
    assign take_scale  = cmd_i.mul_op == MulScale;

    // parts Rr and Ri take the real part of x, Rr and Ir the real part of y
    always_comb begin
      for (int p = 0; p < Parts; p++) begin
        logic y_real;
        y_real = p == PartRr || p == PartIr;
        if (take_gram) begin
          y_sel[p] = YWidth'(y_real ? h_col_i.re : h_col_i.im);
        end else if (take_update) begin
          y_sel[p] = YWidth'(y_real ? lrow_col_i.re : lrow_col_i.im);
        end else if (take_scale) begin
          y_sel[p] = y_real ? YWidth'({1'b0, root_i}) : '0;
        end else if (cmd_i.back) begin
          y_sel[p] = YWidth'(y_real ? pass_back_i.re : pass_back_i.im);
        end else begin
          y_sel[p] = YWidth'(y_real ? pass_fwd_i.re : pass_fwd_i.im);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      for (int p = 0; p < Parts; p++) begin
        logic x_real;
        x_real = p == PartRr || p == PartRi;
        if (take_gram) begin
          x_q[p] <= XWidth'(x_real ? h_row_i.re : h_row_i.im);
          x_hi_q[p] <= XWidth'(x_real ? h_row_i.re : h_row_i.im);
        end else if (take_update) begin
          x_q[p] <= XWidth'(x_real ? lrow_self_i.re : lrow_self_i.im);
          x_hi_q[p] <= XWidth'(x_real ? lrow_self_i.re : lrow_self_i.im);
        end else begin
          x_q[p] <= XWidth'(x_real ? a_o.re : a_o.im);
          x_hi_q[p] <= XWidth'(x_real ? a_o.re : a_o.im);
        end
        digit_lo_q[p] <= booth_digits({1'b0, y_sel[p][SplitWidth-1:0]});
        digit_hi_q[p] <= booth_digits({y_sel[p][YWidth-1], y_sel[p][YWidth-1:SplitWidth]});
      end
    end

    always_ff @(posedge clk_i) begin
      for (int p = 0; p < Parts; p++) begin
        part_lo_q[p] <= booth_product(x_q[p], digit_lo_q[p]);
        part_hi_q[p] <= PartHiWidth'(booth_product(x_hi_q[p], digit_hi_q[p]));
      end
    end

    // In a solve the selected y is the passed value, and the output leaves a cycle ahead like
    // every operand of the array.
    cplx24_t [PassDelay-1:0] pass_q;

    assign pass_in.re = AccWidth'(y_sel[PartRr]);
    assign pass_in.im = AccWidth'(y_sel[PartIi]);

    always_ff @(posedge clk_i) begin
      pass_q <= {pass_q[PassDelay-2:0], pass_in};
    end

    assign pass_o = pass_q[PassDelay-1];
  end else begin : g_operand_select
    localparam int unsigned HalfX = (XWidth + 1) / Halves;

    x_t [Parts-1:0] x_part;
    y_t [Parts-1:0] y_part;

    // Own copy of the command, with its decoded selects registered once for each half of an
    // operand. The copies are kept apart in synthesis, so no select net fans out across the PE.
    (* keep = "true" *) logic [Parts-1:0][Halves-1:0] x_gram_q;
    (* keep = "true" *) logic [Parts-1:0][Halves-1:0] x_update_q;
    (* keep = "true" *) logic [Parts-1:0][Halves-1:0] y_gram_q;
    (* keep = "true" *) logic [Parts-1:0][Halves-1:0] y_scale_q;
    (* keep = "true" *) logic [Parts-1:0][Halves-1:0] y_update_q;
    (* keep = "true" *) logic [Parts-1:0][Halves-1:0] y_back_q;
    (* keep = "true" *) logic [1:0] pass_back_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        x_gram_q <= '0;
        x_update_q <= '0;
        y_gram_q <= '0;
        y_scale_q <= '0;
        y_update_q <= '0;
        y_back_q <= '0;
        pass_back_q <= '0;
      end else begin
        x_gram_q <= {(Parts * Halves) {cmd_i.mul_op == MulGram}};
        x_update_q <= {(Parts * Halves) {cmd_i.mul_op == MulUpdate}};
        y_gram_q <= {(Parts * Halves) {cmd_i.mul_op == MulGram}};
        y_scale_q <= {(Parts * Halves) {cmd_i.mul_op == MulScale}};
        y_update_q <= {(Parts * Halves) {cmd_i.mul_op == MulUpdate}};
        y_back_q <= {(Parts * Halves) {cmd_i.back}};
        pass_back_q <= {2{cmd_i.back}};
      end
    end

    // Parts Rr and Ri take the real part of x, Rr and Ir the real part of y. The low half of
    // y feeds the low product.
    always_comb begin
      for (int p = 0; p < Parts; p++) begin
        logic x_real;
        logic y_real;
        x_t [Halves-1:0] x_pick;
        y_t [Halves-1:0] y_pick;
        x_real = p == PartRr || p == PartRi;
        y_real = p == PartRr || p == PartIr;
        for (int h = 0; h < Halves; h++) begin
          if (x_gram_q[p][h]) begin
            x_pick[h] = XWidth'(x_real ? h_row_i.re : h_row_i.im);
          end else if (x_update_q[p][h]) begin
            x_pick[h] = XWidth'(x_real ? lrow_self_i.re : lrow_self_i.im);
          end else begin
            x_pick[h] = XWidth'(x_real ? a_o.re : a_o.im);
          end
          if (y_gram_q[p][h]) begin
            y_pick[h] = YWidth'(y_real ? h_col_i.re : h_col_i.im);
          end else if (y_update_q[p][h]) begin
            y_pick[h] = YWidth'(y_real ? lrow_col_i.re : lrow_col_i.im);
          end else if (y_scale_q[p][h]) begin
            y_pick[h] = y_real ? YWidth'({1'b0, root_i}) : '0;
          end else if (y_back_q[p][h]) begin
            y_pick[h] = YWidth'(y_real ? pass_back_i.re : pass_back_i.im);
          end else begin
            y_pick[h] = YWidth'(y_real ? pass_fwd_i.re : pass_fwd_i.im);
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

    always_ff @(posedge clk_i) begin
      for (int p = 0; p < Parts; p++) begin
        part_lo_q[p] <= signed'(x_part[p]) * signed'({1'b0, y_part[p][SplitWidth-1:0]});
        part_hi_q[p] <= signed'(x_part[p]) * signed'(y_part[p][YWidth-1:SplitWidth]);
      end
    end

    // solve pass-through
    cplx24_t [PassDelay-1:0] pass_q;
    cplx24_t pass_in;

    assign pass_in.re = pass_back_q[0] ? pass_back_i.re : pass_fwd_i.re;
    assign pass_in.im = pass_back_q[1] ? pass_back_i.im : pass_fwd_i.im;

    always_ff @(posedge clk_i) begin
      pass_q <= {pass_q[PassDelay-2:0], pass_in};
    end

    assign pass_o = pass_q[PassDelay-1];
  end

  // negated parts enter complemented, so their carries join the rounding constants
  always_comb begin
    neg = '0;
    rnd_re = (sum_t'(1) <<< (ShiftSolve - 1));
    rnd_im = (sum_t'(1) <<< (ShiftSolve - 1));
    unique case (cmd.mul_op)
      MulGram: begin
        neg[PartIr] = 1'b1;
        rnd_re = '0;
        rnd_im = sum_t'(1);
      end
      MulScale: begin
        // negated product and rounding constant, so the consumer always subtracts
        neg = '1;
        rnd_re = (sum_t'(1) <<< (ShiftScale - 1)) + sum_t'(1);
        rnd_im = (sum_t'(1) <<< (ShiftScale - 1)) + sum_t'(1);
      end
      MulUpdate: begin
        neg[PartRi] = 1'b1;
        rnd_re = sum_t'(1) <<< (ShiftUpdate - 1);
        rnd_im = (sum_t'(1) <<< (ShiftUpdate - 1)) + sum_t'(1);
      end
      MulSolve: begin
        if (cmd.back) begin
          neg[PartIr] = 1'b1;
          rnd_re = sum_t'(1) <<< (ShiftSolveBack - 1);
          rnd_im = (sum_t'(1) <<< (ShiftSolveBack - 1)) + sum_t'(1);
        end else begin
          neg[PartIi] = 1'b1;
          rnd_re = (sum_t'(1) <<< (ShiftSolve - 1)) + sum_t'(1);
        end
      end
      default: begin
      end
    endcase
  end

  // command of the products
  logic [Parts-1:0] neg_q;
  sum_t rnd_re_q;
  sum_t rnd_im_q;

  always_ff @(posedge clk_i) begin
    neg_q <= neg;
    rnd_re_q <= rnd_re;
    rnd_im_q <= rnd_im;
  end

  // full products, complemented where negated, then the complex sums
  localparam int unsigned Stages = MulLatency - 1;

  sum_t [Parts-1:0] term_q;
  sum_t const_re_q2;
  sum_t const_im_q2;
  sum_t sum_re_q;
  sum_t sum_im_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < Parts; p++) begin
      term_q[p] <= (sum_t'(signed'(part_lo_q[p])) + (sum_t'(signed'(part_hi_q[p])) <<< SplitWidth))
          ^ {SumWidth{neg_q[p]}};
    end
    const_re_q2 <= rnd_re_q;
    const_im_q2 <= rnd_im_q;
  end

  always_ff @(posedge clk_i) begin
    sum_re_q <= term_q[PartRr] + term_q[PartIi] + const_re_q2;
    sum_im_q <= term_q[PartRi] + term_q[PartIr] + const_im_q2;
  end

  // consumers, with their enables decoded a cycle ahead
  mul_op_e op_q[Stages];
  logic [Stages-1:0] first_q;
  logic [Stages-1:0] own_q;
  logic [Stages-1:0] later_q;
  mul_op_e op_ahead;
  (* keep = "true" *) logic [SelCopies-1:0] scale_q;
  (* keep = "true" *) logic [SelCopies-1:0] solve_back_q;
  (* keep = "true" *) logic [SelCopies-1:0] solve_fwd_q;
  (* keep = "true" *) logic [1:0] write_q;
  (* keep = "true" *) logic [Halves-1:0] gram_add_re_q;
  (* keep = "true" *) logic [Halves-1:0] gram_add_im_q;
  (* keep = "true" *) logic [Halves-1:0] gram_clear_re_q;
  (* keep = "true" *) logic [Halves-1:0] gram_clear_im_q;
  logic noise_add_q;

  assign op_ahead = op_q[Stages-2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Stages; s++) begin
        op_q[s] <= MulNone;
      end
      first_q <= '0;
      own_q <= '0;
      later_q <= '0;
      scale_q <= '0;
      solve_back_q <= '0;
      solve_fwd_q <= '0;
      write_q <= '0;
      gram_add_re_q <= '0;
      gram_add_im_q <= '0;
      gram_clear_re_q <= '0;
      gram_clear_im_q <= '0;
      noise_add_q <= 1'b0;
    end else begin
      op_q[0] <= cmd.mul_op;
      for (int s = 1; s < Stages; s++) begin
        op_q[s] <= op_q[s-1];
      end
      first_q <= {first_q[Stages-2:0], cmd.gram_first};
      own_q <= {own_q[Stages-2:0], own_column};
      later_q <= {later_q[Stages-2:0], later_column};
      scale_q <= {SelCopies{op_ahead == MulScale && own_q[Stages-2]}};
      solve_back_q <= {SelCopies{op_ahead == MulSolve && cmd_i.back}};
      solve_fwd_q <= {SelCopies{op_ahead == MulSolve && !cmd_i.back}};
      write_q <= {2{(op_ahead == MulScale && own_q[Stages-2]) ||
                    (op_ahead == MulUpdate && later_q[Stages-2])}};
      gram_add_re_q <= {Halves{op_ahead == MulGram}};
      gram_add_im_q <= {Halves{op_ahead == MulGram}};
      gram_clear_re_q <= {Halves{op_ahead == MulGram && first_q[Stages-2]}};
      gram_clear_im_q <= {Halves{op_ahead == MulGram && first_q[Stages-2]}};
      noise_add_q <= cmd_i.noise && op_ahead != MulGram;
    end
  end

  logic update_en;
  logic signed [DiffWidth-1:0] shifted_re;
  logic signed [DiffWidth-1:0] shifted_im;
  logic signed [DiffWidth-1:0] shifted_hi_re;
  logic signed [DiffWidth-1:0] shifted_hi_im;
  logic signed [AccWidth-1:0] base_re;
  logic signed [AccWidth-1:0] base_im;
  logic unused_shifted;

  assign update_en = op_q[Stages-1] == MulUpdate && later_q[Stages-1];

  function automatic logic signed [DiffWidth-1:0] pick_shift(input sum_t value, input logic scale,
                                                             input logic back, input logic fwd);
    if (scale) begin
      return DiffWidth'(value >>> ShiftScale);
    end
    if (back) begin
      return DiffWidth'(value >>> ShiftSolveBack);
    end
    if (fwd) begin
      return DiffWidth'(value >>> ShiftSolve);
    end
    return DiffWidth'(value >>> ShiftUpdate);
  endfunction

  function automatic logic signed [AccWidth-1:0] pick_base(
      input logic signed [AccWidth-1:0] own_value, input logic signed [AccWidth-1:0] back_value,
      input logic signed [AccWidth-1:0] fwd_value, input logic scale, input logic back,
      input logic fwd);
    if (scale) begin
      return '0;
    end
    if (back) begin
      return back_value;
    end
    if (fwd) begin
      return fwd_value;
    end
    return own_value;
  endfunction

  always_comb begin
    shifted_re = pick_shift(sum_re_q, scale_q[SelShiftRe], solve_back_q[SelShiftRe],
                            solve_fwd_q[SelShiftRe]);
    shifted_im = pick_shift(sum_im_q, scale_q[SelShiftIm], solve_back_q[SelShiftIm],
                            solve_fwd_q[SelShiftIm]);
    shifted_hi_re = pick_shift(sum_re_q, scale_q[SelShiftReHi], solve_back_q[SelShiftReHi],
                               solve_fwd_q[SelShiftReHi]);
    shifted_hi_im = pick_shift(sum_im_q, scale_q[SelShiftImHi], solve_back_q[SelShiftImHi],
                               solve_fwd_q[SelShiftImHi]);
    shifted_re[DiffWidth-1:HalfDiff] = shifted_hi_re[DiffWidth-1:HalfDiff];
    shifted_im[DiffWidth-1:HalfDiff] = shifted_hi_im[DiffWidth-1:HalfDiff];
    base_re = pick_base(
      a_o.re,
      acc_back_i.re,
      acc_fwd_i.re,
      scale_q[SelBaseRe],
      solve_back_q[SelBaseRe],
      solve_fwd_q[SelBaseRe]
    );
    base_im = pick_base(
      a_o.im,
      acc_back_i.im,
      acc_fwd_i.im,
      scale_q[SelBaseIm],
      solve_back_q[SelBaseIm],
      solve_fwd_q[SelBaseIm]
    );
  end

  assign unused_shifted = ^{shifted_hi_re[HalfDiff-1:0], shifted_hi_im[HalfDiff-1:0]};

  // Gram accumulator, written every cycle, with cleared or masked words adding zero
  gram_t gram_re_q;
  gram_t gram_im_q;
  gram_t gram_keep_re;
  gram_t gram_keep_im;
  gram_t gram_term_re;
  gram_t gram_term_im;
  gram_t gram_round;
  sum_t  load_re;
  sum_t  load_im;

  always_comb begin
    for (int b = 0; b < GramWidth; b++) begin
      gram_keep_re[b] = gram_re_q[b] && !gram_clear_re_q[b/HalfGram];
      gram_keep_im[b] = gram_im_q[b] && !gram_clear_im_q[b/HalfGram];
      gram_term_re[b] = sum_re_q[b] && gram_add_re_q[b/HalfGram];
      gram_term_im[b] = sum_im_q[b] && gram_add_im_q[b/HalfGram];
    end
    // rounding constant of the conversion
    gram_round = noise_add_q ? GramWidth'(1 << (ShiftGram - 1)) : '0;
  end

  always_ff @(posedge clk_i) begin
    gram_re_q <= gram_keep_re + gram_term_re + gram_round;
    gram_im_q <= gram_keep_im + gram_term_im + gram_round;
  end

  assign load_re = sum_t'(gram_re_q) >>> ShiftGram;
  assign load_im = sum_t'(gram_im_q) >>> ShiftGram;

  acc_sat_t load_sat_re;
  acc_sat_t load_sat_im;
  acc_sat_t diff_sat_re;
  acc_sat_t diff_sat_im;

  // converted a cycle ahead of the load command
  always_ff @(posedge clk_i) begin
    load_sat_re <= acc_sat(load_re);
    load_sat_im <= acc_sat(load_im);
  end

  // Subtract on 26 bits, enough for every shifted value of 25 bits, and saturate a larger one
  // at once, which keeps the carry chain short.
  localparam int unsigned ShortWidth = AccWidth + 2;

  function automatic acc_sat_t short_diff_sat(input logic signed [AccWidth-1:0] base,
                                              input logic signed [DiffWidth-1:0] shifted);
    logic fits;
    logic signed [ShortWidth-1:0] diff;
    acc_sat_t result;
    fits   = &shifted[DiffWidth-1:AccWidth] || !(|shifted[DiffWidth-1:AccWidth]);
    diff   = ShortWidth'(base) - ShortWidth'(shifted);
    result = acc_sat(sum_t'(diff));
    if (!fits) begin
      result.event_flag = 1'b1;
      result.value = shifted[DiffWidth-1] ? {1'b0, {(AccWidth - 1) {1'b1}}} :
          {1'b1, {(AccWidth - 1) {1'b0}}};
    end
    return result;
  endfunction

  assign diff_sat_re = short_diff_sat(base_re, shifted_re);
  assign diff_sat_im = short_diff_sat(base_im, shifted_im);

  // matrix entry, A then L
  logic acc_valid;
  logic [PeSatWidth-1:0] sat_d;

  assign acc_valid = cmd.back ? acc_valid_back_i : acc_valid_fwd_i;

  always_ff @(posedge clk_i) begin
    if (load_q[0]) begin
      a_o.re <= active_i ? load_sat_re.value : '0;
    end else if (write_q[0]) begin
      a_o.re <= diff_sat_re.value;
    end
    if (load_q[1]) begin
      a_o.im <= active_i ? load_sat_im.value : '0;
    end else if (write_q[1]) begin
      a_o.im <= diff_sat_im.value;
    end
    acc_o.re <= diff_sat_re.value;
    acc_o.im <= diff_sat_im.value;
  end

  always_comb begin
    sat_d = '0;
    if (active_i) begin
      if (cmd.load) begin
        sat_d = PeSatWidth'(load_sat_re.event_flag) + PeSatWidth'(load_sat_im.event_flag);
      end else if (write_q[0] || ((solve_back_q[SelBaseRe] || solve_fwd_q[SelBaseRe]) && acc_valid)) begin
        sat_d = PeSatWidth'(diff_sat_re.event_flag) + PeSatWidth'(diff_sat_im.event_flag);
      end
    end
  end

  // counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_valid_o <= 1'b0;
      sat_o <= '0;
    end else begin
      acc_valid_o <= (solve_back_q[SelBaseRe] || solve_fwd_q[SelBaseRe]) && acc_valid;
      sat_o <= sat_d;
    end
  end

  // assertions
  one_entry_op_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd.load |-> !write_q[0]);

  copies_equal_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (&scale_q || !(|scale_q)) && (&solve_back_q || !(|solve_back_q)) &&
    (&gram_add_re_q || !(|gram_add_re_q)) && load_q[0] == cmd.load &&
    write_q[0] == ((op_q[Stages-1] == MulScale && own_q[Stages-1]) || update_en));

  if (!OperandStage) begin : g_select_checks
    select_copies_equal_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (&g_operand_select.x_gram_q || !(|g_operand_select.x_gram_q)) &&
      (&g_operand_select.y_back_q || !(|g_operand_select.y_back_q)) &&
      g_operand_select.pass_back_q[0] == cmd.back);
  end

  solve_back_current_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    solve_back_q[0] == (op_q[Stages-1] == MulSolve && cmd.back));

  solve_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) acc_valid_o |-> !$isunknown(acc_o));

  below_diagonal_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_i > col_i);

  position_fixed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $stable({row_i, col_i}));

endmodule
