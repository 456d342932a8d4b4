module lup_bpu_pe_offdiag
  import lup_pkg::*;
  import lup_bpu_pkg::*;
#(
  parameter int unsigned Row = 1,
  parameter int unsigned Col = 0
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  array_cmd_t                 cmd_i,
  input  logic                       active_i,
  input  cplx16_t                    h_row_i,
  input  cplx16_t                    h_col_i,
  input  logic       [RootWidth-1:0] root_i,
  input  cplx24_t                    lrow_self_i,
  input  cplx24_t                    lrow_col_i,
  input  logic                       acc_valid_fwd_i,
  input  cplx24_t                    acc_fwd_i,
  input  logic                       acc_valid_back_i,
  input  cplx24_t                    acc_back_i,
  input  cplx24_t                    pass_fwd_i,
  input  cplx24_t                    pass_back_i,
  output logic                       acc_valid_o,
  output cplx24_t                    acc_o,
  output cplx24_t                    pass_o,
  output cplx24_t                    a_o,
  output logic       [          1:0] sat_o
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

  // own copy of the command, because it selects the operands of every multiplier
  array_cmd_t cmd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd <= '{mul_op: MulNone, default: '0};
    end else begin
      cmd <= cmd_i;
    end
  end

  // operand select
  x_t x_re;
  x_t x_im;
  y_t y_re;
  y_t y_im;
  logic [Parts-1:0] neg;
  sum_t rnd;
  cplx24_t pass_in;
  logic own_column;

  logic later_column;
  logic unused_cmd;

  assign own_column = cmd.column == UserIdxWidth'(Col);
  assign unused_cmd = cmd.pivot;

  if (Row <= Col) begin : g_bad_position
    $error("lup_bpu_pe_offdiag: Row %0d must be below the diagonal, Col %0d", Row, Col);
  end

  if (Col == 0) begin : g_first
    assign later_column = 1'b0;
  end else begin : g_later
    assign later_column = cmd.column < UserIdxWidth'(Col);
  end
  assign pass_in = cmd.back ? pass_back_i : pass_fwd_i;

  always_comb begin
    x_re = XWidth'(a_o.re);
    x_im = XWidth'(a_o.im);
    y_re = YWidth'(pass_in.re);
    y_im = YWidth'(pass_in.im);
    neg  = '0;
    rnd  = sum_t'(1) <<< (ShiftSolve - 1);
    unique case (cmd.mul_op)
      MulGram: begin
        x_re = XWidth'(h_row_i.re);
        x_im = XWidth'(h_row_i.im);
        y_re = YWidth'(h_col_i.re);
        y_im = YWidth'(h_col_i.im);
        neg[PartIr] = 1'b1;
        rnd = '0;
      end
      MulScale: begin
        // negated product and rounding constant, so the consumer always subtracts
        y_re = YWidth'({1'b0, root_i});
        y_im = '0;
        neg  = '1;
        rnd  = (sum_t'(1) <<< (ShiftScale - 1)) - sum_t'(1);
      end
      MulUpdate: begin
        x_re = XWidth'(lrow_self_i.re);
        x_im = XWidth'(lrow_self_i.im);
        y_re = YWidth'(lrow_col_i.re);
        y_im = YWidth'(lrow_col_i.im);
        neg[PartRi] = 1'b1;
        rnd = sum_t'(1) <<< (ShiftUpdate - 1);
      end
      MulSolve: begin
        if (cmd.back) begin
          neg[PartIr] = 1'b1;
          rnd = sum_t'(1) <<< (ShiftSolveBack - 1);
        end else begin
          neg[PartIi] = 1'b1;
        end
      end
      default: begin
      end
    endcase
  end

  // partial products
  part_lo_t [Parts-1:0] part_lo_q;
  part_hi_t [Parts-1:0] part_hi_q;
  logic [Parts-1:0] neg_q;
  sum_t rnd_q;
  x_t [Parts-1:0] x_part;
  y_t [Parts-1:0] y_part;

  assign x_part = {x_im, x_re, x_im, x_re};
  assign y_part = {y_re, y_im, y_im, y_re};

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < Parts; p++) begin
      part_lo_q[p] <= signed'(x_part[p]) * signed'({1'b0, y_part[p][SplitWidth-1:0]});
      part_hi_q[p] <= signed'(x_part[p]) * signed'(y_part[p][YWidth-1:SplitWidth]);
    end
    neg_q <= neg;
    rnd_q <= rnd;
  end

  // full products, then the complex sums
  localparam int unsigned Stages = MulLatency - 1;

  sum_t [Parts-1:0] prod_q;
  logic [Parts-1:0] neg_q2;
  sum_t const_re_q2;
  sum_t const_im_q2;
  sum_t sum_re_q;
  sum_t sum_im_q;
  sum_t [Parts-1:0] term;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < Parts; p++) begin
      prod_q[p] <= sum_t'(signed'(part_lo_q[p])) + (sum_t'(signed'(part_hi_q[p])) <<< SplitWidth);
    end
    neg_q2 <= neg_q;
    const_re_q2 <= rnd_q + sum_t'(neg_q[PartRr]) + sum_t'(neg_q[PartIi]);
    const_im_q2 <= rnd_q + sum_t'(neg_q[PartRi]) + sum_t'(neg_q[PartIr]);
  end

  // a negated product enters complemented, its carry is in the constant
  always_comb begin
    for (int p = 0; p < Parts; p++) begin
      term[p] = prod_q[p] ^ {SumWidth{neg_q2[p]}};
    end
  end

  always_ff @(posedge clk_i) begin
    sum_re_q <= term[PartRr] + term[PartIi] + const_re_q2;
    sum_im_q <= term[PartRi] + term[PartIr] + const_im_q2;
  end

  // consumers
  mul_op_e op_q[Stages];
  logic [Stages-1:0] first_q;
  logic [Stages-1:0] own_q;
  logic [Stages-1:0] upd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Stages; s++) begin
        op_q[s] <= MulNone;
      end
      first_q <= '0;
      own_q   <= '0;
      upd_q   <= '0;
    end else begin
      op_q[0] <= cmd.mul_op;
      for (int s = 1; s < Stages; s++) begin
        op_q[s] <= op_q[s-1];
      end
      first_q <= {first_q[Stages-2:0], cmd.gram_first};
      own_q   <= {own_q[Stages-2:0], own_column};
      upd_q   <= {upd_q[Stages-2:0], later_column};
    end
  end

  logic scale_en;
  logic update_en;
  logic solve_en;
  logic gram_en;
  logic gram_first;
  cplx24_t base;
  logic signed [DiffWidth-1:0] shifted_re;
  logic signed [DiffWidth-1:0] shifted_im;
  logic signed [DiffWidth-1:0] diff_narrow_re;
  logic signed [DiffWidth-1:0] diff_narrow_im;
  sum_t diff_re;
  sum_t diff_im;

  assign scale_en = op_q[Stages-1] == MulScale && own_q[Stages-1];
  assign update_en = op_q[Stages-1] == MulUpdate && upd_q[Stages-1];
  assign solve_en = op_q[Stages-1] == MulSolve;
  assign gram_en = op_q[Stages-1] == MulGram;
  assign gram_first = first_q[Stages-1];

  always_comb begin
    base = a_o;
    shifted_re = DiffWidth'(sum_re_q >>> ShiftUpdate);
    shifted_im = DiffWidth'(sum_im_q >>> ShiftUpdate);
    if (scale_en) begin
      base = '0;
      shifted_re = DiffWidth'(sum_re_q >>> ShiftScale);
      shifted_im = DiffWidth'(sum_im_q >>> ShiftScale);
    end else if (solve_en && cmd.back) begin
      base = acc_back_i;
      shifted_re = DiffWidth'(sum_re_q >>> ShiftSolveBack);
      shifted_im = DiffWidth'(sum_im_q >>> ShiftSolveBack);
    end else if (solve_en) begin
      base = acc_fwd_i;
      shifted_re = DiffWidth'(sum_re_q >>> ShiftSolve);
      shifted_im = DiffWidth'(sum_im_q >>> ShiftSolve);
    end
    diff_narrow_re = DiffWidth'(base.re) - shifted_re;
    diff_narrow_im = DiffWidth'(base.im) - shifted_im;
    diff_re = sum_t'(diff_narrow_re);
    diff_im = sum_t'(diff_narrow_im);
  end

  // gram accumulator
  gram_t gram_re_q;
  gram_t gram_im_q;
  sum_t  load_re;
  sum_t  load_im;

  always_ff @(posedge clk_i) begin
    if (gram_en) begin
      gram_re_q <= (gram_first ? '0 : gram_re_q) + GramWidth'(sum_re_q);
      gram_im_q <= (gram_first ? '0 : gram_im_q) + GramWidth'(sum_im_q);
    end else if (cmd.noise) begin
      // rounding constant of the conversion
      gram_re_q <= gram_re_q + GramWidth'(1 << (ShiftGram - 1));
      gram_im_q <= gram_im_q + GramWidth'(1 << (ShiftGram - 1));
    end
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
  assign diff_sat_re = acc_sat(diff_re);
  assign diff_sat_im = acc_sat(diff_im);

  // matrix entry, A then L
  logic acc_valid;
  logic [1:0] sat_d;

  assign acc_valid = cmd.back ? acc_valid_back_i : acc_valid_fwd_i;

  always_ff @(posedge clk_i) begin
    if (cmd.load) begin
      a_o.re <= active_i ? load_sat_re.value : '0;
      a_o.im <= active_i ? load_sat_im.value : '0;
    end else if (scale_en || update_en) begin
      a_o.re <= diff_sat_re.value;
      a_o.im <= diff_sat_im.value;
    end
    acc_o.re <= diff_sat_re.value;
    acc_o.im <= diff_sat_im.value;
  end

  always_comb begin
    sat_d = '0;
    if (active_i) begin
      if (cmd.load) begin
        sat_d = {1'b0, load_sat_re.event_flag} + {1'b0, load_sat_im.event_flag};
      end else if (scale_en || update_en || (solve_en && acc_valid)) begin
        sat_d = {1'b0, diff_sat_re.event_flag} + {1'b0, diff_sat_im.event_flag};
      end
    end
  end

  // solve pass-through and counters
  cplx24_t [PassDelay-1:0] pass_q;

  always_ff @(posedge clk_i) begin
    pass_q <= {pass_q[PassDelay-2:0], pass_in};
  end

  assign pass_o = pass_q[PassDelay-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_valid_o <= 1'b0;
      sat_o <= '0;
    end else begin
      acc_valid_o <= solve_en && acc_valid;
      sat_o <= sat_d;
    end
  end

  // assertions
  one_entry_op_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd.load |-> !(scale_en || update_en));

  solve_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) acc_valid_o |-> !$isunknown(acc_o));

endmodule
