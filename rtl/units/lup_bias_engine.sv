module lup_bias_engine
  import lup_pkg::*;
  import lup_bpu_tables_pkg::*;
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

  localparam int unsigned MantWidth = 12;
  localparam int unsigned ExpWidth = 3;
  localparam int unsigned ProdWidth = 2 * MantWidth;
  localparam int unsigned MuAccWidth = 40;
  localparam int unsigned MuShift = 7;
  localparam int unsigned MuWidth = 16;
  localparam int unsigned MsbWidth = 4;
  localparam int unsigned RecipIndexWidth = 8;
  localparam int unsigned RecipShift = 7;
  localparam int unsigned ResidualWidth = 2 * MuWidth;
  localparam int unsigned RecipWidth = 24;
  localparam int unsigned RecipShiftOut = 24;
  localparam int unsigned InvBiasShift = 5;
  localparam int unsigned SinrShift = 17;
  localparam int unsigned SinrSplit = 12;
  localparam int unsigned SinrProdWidth = MuWidth + RecipWidth;
  localparam int unsigned SinrShiftWidth = $clog2(SinrProdWidth + 1);
  localparam int unsigned TermsLatency = 13;
  localparam int unsigned RefineWidth = MuWidth + ResidualWidth + 1;
  localparam int unsigned InvWideWidth = RecipWidth + InvBiasShift + 1;
  localparam int unsigned InvLowWidth = MuWidth + 1;
  localparam int unsigned CheckSplit = 8;

  typedef struct packed {
    logic signed [MantWidth-1:0] re;
    logic signed [MantWidth-1:0] im;
    logic [ExpWidth-1:0]         exp;
  } vp_t;

  // shared exponent: a part fits a shift of e when its bits above 10 + e match the sign
  localparam int unsigned ExpMax = SampleWidth - MantWidth;

  function automatic logic [ExpWidth-1:0] vp_exp(input cplx16_t value);
    logic [SampleWidth-1:0] re_sign;
    logic [SampleWidth-1:0] im_sign;
    logic [ExpWidth-1:0] exp;
    re_sign = value.re ^ {SampleWidth{value.re[SampleWidth-1]}};
    im_sign = value.im ^ {SampleWidth{value.im[SampleWidth-1]}};
    exp = ExpWidth'(ExpMax);
    for (int e = ExpMax - 1; e >= 0; e--) begin
      if ((re_sign >> (MantWidth - 1 + e)) == '0 && (im_sign >> (MantWidth - 1 + e)) == '0) begin
        exp = ExpWidth'(e);
      end
    end
    return exp;
  endfunction

  function automatic vp_t to_vp(input cplx16_t value, input logic [ExpWidth-1:0] exp);
    vp_t result;
    result.re  = MantWidth'(value.re >>> exp);
    result.im  = MantWidth'(value.im >>> exp);
    result.exp = exp;
    return result;
  endfunction

  function automatic logic [MsbWidth-1:0] msb16(input logic [MuWidth-1:0] value);
    logic [MsbWidth-1:0] position;
    position = '0;
    for (int b = 0; b < MuWidth; b++) begin
      if (value[b]) begin
        position = MsbWidth'(b);
      end
    end
    return position;
  endfunction

  // input register
  localparam int unsigned FrontDepth = 5;

  logic [FrontDepth-3:0] valid_q;
  (* keep = "true" *) logic [Users-1:0] term_valid_q;
  logic [FrontDepth-1:0] first_q;
  logic [FrontDepth-1:0] last_q;
  logic [Users-1:0] acc_first_q;
  user_vec_t w_q;
  user_vec_t h_q;

  // users whose own pivot is floored, unresolved at every noise variance (test 1)
  logic [Users-1:0] floored_q;

  always_ff @(posedge clk_i) begin
    w_q <= w_i;
    h_q <= h_i;
    floored_q <= floored_i;
  end

  // Each accumulator starts at the rounding constant of mu, which keeps an add out of the
  // path into mu_round_q.
  localparam logic signed [MuAccWidth-1:0] MuRound = MuAccWidth'(1 << (MuShift - 1));

  // variable point, products, accumulation
  user_vec_t w_raw_q;
  user_vec_t h_raw_q;
  logic [Users-1:0][ExpWidth-1:0] w_exp_q;
  logic [Users-1:0][ExpWidth-1:0] h_exp_q;
  vp_t [Users-1:0] w_vp_q;
  vp_t [Users-1:0] h_vp_q;
  logic signed [Users-1:0][ProdWidth-1:0] prod_re_q;
  logic signed [Users-1:0][ProdWidth-1:0] prod_im_q;
  logic [Users-1:0][ExpWidth:0] exp_q;
  logic signed [Users-1:0][MuAccWidth-1:0] term_q;
  logic signed [Users-1:0][MuAccWidth-1:0] mu_acc_q;

  always_ff @(posedge clk_i) begin
    for (int u = 0; u < Users; u++) begin
      w_raw_q[u] <= w_q[u];
      h_raw_q[u] <= h_q[u];
      w_exp_q[u] <= vp_exp(w_q[u]);
      h_exp_q[u] <= vp_exp(h_q[u]);
      w_vp_q[u] <= to_vp(w_raw_q[u], w_exp_q[u]);
      h_vp_q[u] <= to_vp(h_raw_q[u], h_exp_q[u]);
      prod_re_q[u] <= ProdWidth'(w_vp_q[u].re * h_vp_q[u].re);
      prod_im_q[u] <= ProdWidth'(w_vp_q[u].im * h_vp_q[u].im);
      exp_q[u] <= {1'b0, w_vp_q[u].exp} + {1'b0, h_vp_q[u].exp};
      // invalid cycles add zero, so the accumulator needs no enable
      term_q[u] <= term_valid_q[u]
                 ? (MuAccWidth'(signed'(prod_re_q[u])) - MuAccWidth'(signed'(prod_im_q[u]))) <<< exp_q[u]
                 : '0;
      mu_acc_q[u] <= (acc_first_q[u] ? MuRound : signed'(mu_acc_q[u])) + signed'(term_q[u]);
    end
  end

  // Gain of each user's filter row on the other active columns, for the unresolved users:
  // g = sum over the other active columns of h (s20), x_acc = sum of vp(W) vpg(g) with the full
  // complex product, and x = sat_s(rs(x_acc, 11), 16). The column sum and the difference take a
  // stage each, so the products come GainDelay stages after those of mu, and W's variable-point
  // value waits for them.
  localparam int unsigned GainWidth = SampleWidth + 4;
  localparam int unsigned GainExpWidth = 4;
  localparam int unsigned GainExpMax = GainWidth - MantWidth;
  localparam int unsigned GainDelay = 2;
  localparam int unsigned CrossWidth = ProdWidth + 1;
  localparam int unsigned XTermWidth = CrossWidth + ExpMax + GainExpMax;
  localparam int unsigned XAccWidth = 44;
  localparam int unsigned XShift = 11;
  localparam int unsigned XRoundWidth = XAccWidth - XShift;
  localparam int unsigned XWidth = 16;

  typedef struct packed {
    logic signed [GainWidth-1:0] re;
    logic signed [GainWidth-1:0] im;
  } gain_t;

  typedef struct packed {
    logic signed [MantWidth-1:0] re;
    logic signed [MantWidth-1:0] im;
    logic [GainExpWidth-1:0]     exp;
  } vpg_t;

  typedef struct packed {
    logic signed [XWidth-1:0] re;
    logic signed [XWidth-1:0] im;
  } x_t;

  // the sum of the masked columns of a row, as a balanced tree of two-input adds
  function automatic gain_t column_sum(input user_vec_t row, input logic [Users-1:0] mask);
    gain_t node[Users];
    for (int j = 0; j < Users; j++) begin
      node[j].re = mask[j] ? GainWidth'(row[j].re) : '0;
      node[j].im = mask[j] ? GainWidth'(row[j].im) : '0;
    end
    for (int level = 0; level < UserIdxWidth; level++) begin
      for (int j = 0; j < Users; j += 2 << level) begin
        node[j].re = node[j].re + node[j+(1<<level)].re;
        node[j].im = node[j].im + node[j+(1<<level)].im;
      end
    end
    return node[0];
  endfunction

  // shared exponent of a gain, 0..8: a part fits a shift of e when its bits above 10 + e match
  // the sign
  function automatic logic [GainExpWidth-1:0] vpg_exp(input gain_t value);
    logic [GainWidth-1:0] re_sign;
    logic [GainWidth-1:0] im_sign;
    logic [GainExpWidth-1:0] exp;
    re_sign = value.re ^ {GainWidth{value.re[GainWidth-1]}};
    im_sign = value.im ^ {GainWidth{value.im[GainWidth-1]}};
    exp = GainExpWidth'(GainExpMax);
    for (int e = GainExpMax - 1; e >= 0; e--) begin
      if ((re_sign >> (MantWidth - 1 + e)) == '0 && (im_sign >> (MantWidth - 1 + e)) == '0) begin
        exp = GainExpWidth'(e);
      end
    end
    return exp;
  endfunction

  function automatic vpg_t to_vpg(input gain_t value, input logic [GainExpWidth-1:0] exp);
    vpg_t result;
    result.re  = MantWidth'(value.re >>> exp);
    result.im  = MantWidth'(value.im >>> exp);
    result.exp = exp;
    return result;
  endfunction

  function automatic logic signed [XWidth-1:0] x_sat(input logic signed [XRoundWidth-1:0] value);
    if (value > XRoundWidth'((1 << (XWidth - 1)) - 1)) begin
      return {1'b0, {(XWidth - 1) {1'b1}}};
    end else if (value < -XRoundWidth'(1 << (XWidth - 1))) begin
      return {1'b1, {(XWidth - 1) {1'b0}}};
    end
    return value[XWidth-1:0];
  endfunction

  // Each accumulator starts at the rounding constant of x, as that of mu does, loaded in the
  // cycle before the first term so that the choice follows the add.
  localparam logic signed [XAccWidth-1:0] XRound = XAccWidth'(1 << (XShift - 1));

  logic [Users-1:0] column_active_q;
  gain_t gain_total_q;
  gain_t [Users-1:0] gain_q;
  gain_t [Users-1:0] gain_raw_q;
  logic [Users-1:0][GainExpWidth-1:0] gain_exp_q;
  vpg_t [Users-1:0] gain_vp_q;
  vp_t [Users-1:0] w_vp_hold_q[GainDelay];
  logic signed [Users-1:0][ProdWidth-1:0] cross_rr_q;
  logic signed [Users-1:0][ProdWidth-1:0] cross_ii_q;
  logic signed [Users-1:0][ProdWidth-1:0] cross_ri_q;
  logic signed [Users-1:0][ProdWidth-1:0] cross_ir_q;
  logic [Users-1:0][GainExpWidth:0] cross_exp_q;
  logic signed [Users-1:0][XTermWidth-1:0] x_term_re_q;
  logic signed [Users-1:0][XTermWidth-1:0] x_term_im_q;
  logic signed [Users-1:0][XAccWidth-1:0] x_acc_re_q;
  logic signed [Users-1:0][XAccWidth-1:0] x_acc_im_q;
  x_t [Users-1:0] x_q;
  logic [GainDelay-1:0] x_valid_q;
  (* keep = "true" *) logic [Users-1:0] x_term_valid_q;
  logic [GainDelay-1:0] x_first_q;
  logic [Users-1:0] x_acc_init_q;

  // padded columns never enter the sum, whatever their rows carry
  always_ff @(posedge clk_i) begin
    column_active_q <= column_active_i;
    gain_total_q <= column_sum(h_q, column_active_q);
  end

  always_ff @(posedge clk_i) begin
    w_vp_hold_q[0] <= w_vp_q;
    for (int s = 1; s < GainDelay; s++) begin
      w_vp_hold_q[s] <= w_vp_hold_q[s-1];
    end
    for (int u = 0; u < Users; u++) begin
      vp_t w_vp;
      logic signed [CrossWidth-1:0] cross_re;
      logic signed [CrossWidth-1:0] cross_im;
      w_vp = w_vp_hold_q[GainDelay-1][u];
      cross_re = CrossWidth'(signed'(cross_rr_q[u])) - CrossWidth'(signed'(cross_ii_q[u]));
      cross_im = CrossWidth'(signed'(cross_ri_q[u])) + CrossWidth'(signed'(cross_ir_q[u]));
      gain_q[u].re <= gain_total_q.re - GainWidth'(h_raw_q[u].re);
      gain_q[u].im <= gain_total_q.im - GainWidth'(h_raw_q[u].im);
      gain_raw_q[u] <= gain_q[u];
      gain_exp_q[u] <= vpg_exp(gain_q[u]);
      gain_vp_q[u] <= to_vpg(gain_raw_q[u], gain_exp_q[u]);
      cross_rr_q[u] <= ProdWidth'(w_vp.re * gain_vp_q[u].re);
      cross_ii_q[u] <= ProdWidth'(w_vp.im * gain_vp_q[u].im);
      cross_ri_q[u] <= ProdWidth'(w_vp.re * gain_vp_q[u].im);
      cross_ir_q[u] <= ProdWidth'(w_vp.im * gain_vp_q[u].re);
      cross_exp_q[u] <= (GainExpWidth + 1)'(w_vp.exp) + {1'b0, gain_vp_q[u].exp};
      // invalid cycles add zero, as for mu
      x_term_re_q[u] <= x_term_valid_q[u] ? XTermWidth'(cross_re) <<< cross_exp_q[u] : '0;
      x_term_im_q[u] <= x_term_valid_q[u] ? XTermWidth'(cross_im) <<< cross_exp_q[u] : '0;
      x_acc_re_q[u] <= x_acc_init_q[u] ? XRound :
          signed'(x_acc_re_q[u]) + XAccWidth'(signed'(x_term_re_q[u]));
      x_acc_im_q[u] <= x_acc_init_q[u] ? XRound :
          signed'(x_acc_im_q[u]) + XAccWidth'(signed'(x_term_im_q[u]));
      x_q[u].re <= x_sat(XRoundWidth'(signed'(x_acc_re_q[u]) >>> XShift));
      x_q[u].im <= x_sat(XRoundWidth'(signed'(x_acc_im_q[u]) >>> XShift));
    end
  end

  // radix-4 Booth digits of a half of T0, both halves of CheckSplit bits
  localparam int unsigned DigitCount = CheckSplit / 2 + 1;
  localparam int unsigned PickWidth = MuWidth + 2;
  localparam int unsigned CheckWidth = MuWidth + CheckSplit;

  typedef lup_bpu_pkg::booth_t [DigitCount-1:0] digits_t;

  function automatic digits_t booth_digits(input logic [CheckSplit-1:0] value);
    digits_t digits;
    logic [2*DigitCount:0] bits;
    bits = {2'b00, value, 1'b0};
    for (int k = 0; k < DigitCount; k++) begin
      digits[k] = lup_bpu_pkg::booth_digit(bits[2*k+:3]);
    end
    return digits;
  endfunction

  // the sum of the digits' multiples of x, each complemented and corrected where negative
  function automatic logic [CheckWidth-1:0] booth_product(input logic [MuWidth-1:0] x,
                                                          input digits_t digits);
    logic [CheckWidth-1:0] total;
    total = '0;
    for (int k = 0; k < DigitCount; k++) begin
      logic [PickWidth-1:0] pick;
      pick = digits[k].one ? PickWidth'(x) : digits[k].two ? PickWidth'(x) << 1 : '0;
      if (digits[k].neg) begin
        pick = ~pick;
      end
      total += (CheckWidth'(signed'(pick)) << (2 * k)) + (CheckWidth'(digits[k].neg) << (2 * k));
    end
    return total;
  endfunction

  // mu, then both reciprocals: table seed and one Newton step
  localparam int unsigned HoldDepth = 10;
  localparam int unsigned AtRecip = 6;
  localparam int unsigned AtSinr = 8;

  // stages of done_q in step with mu_q and x_q
  localparam int unsigned MuStage = 2;
  localparam int unsigned XStage = MuStage + GainDelay - 1;

  logic [TermsLatency-1:0] done_q;
  logic signed [Users-1:0][MuAccWidth-MuShift-1:0] mu_round_q;
  logic [Users-1:0][MuWidth-1:0] mu_q;
  logic [Users-1:0][1:0][MuWidth-1:0] arg_q;
  logic [Users-1:0][1:0][MsbWidth-1:0] msb_q;
  logic [Users-1:0][1:0][MuWidth-1:0] norm_q;
  logic [Users-1:0][1:0][MuWidth-1:0] norm_d_q;
  logic [Users-1:0][1:0][MuWidth-1:0] seed_q;
  logic [Users-1:0][1:0][MuWidth-1:0] seed_d_q;
  logic [Users-1:0][1:0][MuWidth+CheckSplit-1:0] check_lo_q;
  logic [Users-1:0][1:0][2*MuWidth-CheckSplit-1:0] check_hi_q;
  logic [Users-1:0][1:0][MuWidth-1:0] seed_dd_q;
  (* keep = "true" *) logic [Users-1:0][1:0][MuWidth-1:0] seed_hi_dd_q;
  logic [Users-1:0][1:0][MuWidth+CheckSplit-1:0] check_lo;
  logic [Users-1:0][1:0][2*MuWidth-CheckSplit-1:0] check_hi;
  logic [Users-1:0][1:0][ResidualWidth-1:0] residual_q;
  logic [Users-1:0][1:0][2*MuWidth-1:0] refine_lo_q;
  logic [Users-1:0][1:0][2*MuWidth-1:0] refine_hi_q;
  logic [Users-1:0][1:0][MuWidth-1:0] seed_ddd_q;
  logic [Users-1:0][1:0][RecipWidth-1:0] recip_q;
  logic [Users-1:0][InvWideWidth-1:0] inv_shift_q;
  logic [Users-1:0][MuWidth-1:0] inv_bias_q;
  logic [Users-1:0] inv_bias_sat_q;
  logic [Users-1:0][MuWidth+SinrSplit-1:0] sinr_lo_q;
  logic [Users-1:0][MuWidth+RecipWidth-SinrSplit-1:0] sinr_hi_q;
  logic [Users-1:0][SinrProdWidth-1:0] sinr_round_q;
  logic [Users-1:0][SinrProdWidth-1:0] sinr_prod_q;
  logic [Users-1:0][SinrWidth-1:0] sinr_shift_q;
  logic [Users-1:0][MuWidth-1:0] mu_hold_q[HoldDepth];
  logic [Users-1:0][MsbWidth-1:0] msb_hold_q[HoldDepth];
  logic [Users-1:0][MsbWidth-1:0] rest_msb_hold_q[HoldDepth];

  // Tests 2 and 3 of an unresolved user: the bias above 1 + 2^-4, and in a job without soft input
  // 2^6 |x|^2 > max(mu (2^16 - mu), 2^28). With q = mu - 2^15, mu (2^16 - mu) = 2^30 - q^2, so
  // test 3 is 2^6 |x|^2 + min(q^2, 3 2^28) > 2^30, and q^2 <= 3 2^28 exactly when
  // |q| <= 28377. A part of x outside s14 passes the test whatever the rest, so only the low 14
  // bits of each part are squared.
  localparam int MuOver = (1 << MuWidth) + (1 << 12);
  localparam int unsigned QWidth = MuWidth - 1;
  localparam int unsigned QNear = 28377;
  localparam int unsigned QSquareWidth = 2 * QWidth;
  localparam int unsigned XSquareIn = 14;
  localparam int unsigned XSquareWidth = 2 * XSquareIn - 1;
  localparam int unsigned XPowerWidth = XSquareWidth + 1;
  localparam int unsigned XPowerShift = 6;
  localparam int unsigned XSumWidth = XPowerWidth + XPowerShift;
  localparam int unsigned XSumLimitAt = 30;
  localparam int unsigned QSquareMaxAt = 28;

  logic [Users-1:0] over_q;
  logic [Users-1:0][QWidth-1:0] q_abs_q;
  logic [Users-1:0] q_far_q;
  logic [Users-1:0][QSquareWidth-1:0] q_square_q;
  logic [Users-1:0] q_far_d_q;
  logic [Users-1:0][1:0][XSquareWidth-1:0] x_square_q;
  logic [Users-1:0] x_big_q;
  logic [Users-1:0][XPowerWidth-1:0] x_power_q;
  logic [Users-1:0] x_big_d_q;
  logic [Users-1:0][XSumWidth-1:0] x_sum_q;
  logic [Users-1:0] x_big_dd_q;
  logic [Users-1:0] unresolved_q;

  always_ff @(posedge clk_i) begin
    for (int u = 0; u < Users; u++) begin
      logic [MsbWidth-1:0] p;

      // mu = rs(mu_acc, 7) clamped to [1, 2^16 - 1], never counted as an event
      mu_round_q[u] <= (MuAccWidth - MuShift)'(signed'(mu_acc_q[u]) >>> MuShift);
      if (signed'(mu_round_q[u]) < (MuAccWidth - MuShift)'(1)) begin
        mu_q[u] <= MuWidth'(1);
      end else if (signed'(mu_round_q[u]) > (MuAccWidth - MuShift)'((1 << MuWidth) - 1)) begin
        mu_q[u] <= '1;
      end else begin
        mu_q[u] <= MuWidth'(mu_round_q[u]);
      end
      over_q[u] <= signed'(mu_round_q[u]) > (MuAccWidth - MuShift)'(MuOver);

      // arguments mu and 2^16 - mu, with their leading ones
      arg_q[u][0] <= mu_q[u];
      arg_q[u][1] <= MuWidth'((1 << MuWidth) - int'(mu_q[u]));
      msb_q[u][0] <= msb16(mu_q[u]);
      msb_q[u][1] <= msb16(MuWidth'((1 << MuWidth) - int'(mu_q[u])));
      mu_hold_q[0][u] <= mu_q[u];
      msb_hold_q[0][u] <= msb16(mu_q[u]);
      rest_msb_hold_q[0][u] <= msb16(MuWidth'((1 << MuWidth) - int'(mu_q[u])));
      for (int s = 1; s < HoldDepth; s++) begin
        mu_hold_q[s][u] <= mu_hold_q[s-1][u];
        msb_hold_q[s][u] <= msb_hold_q[s-1][u];
        rest_msb_hold_q[s][u] <= rest_msb_hold_q[s-1][u];
      end

      for (int k = 0; k < 2; k++) begin
        // n, then the seed T0
        norm_q[u][k] <= arg_q[u][k] << (MsbWidth'(MuWidth - 1) - msb_q[u][k]);
        norm_d_q[u][k] <= norm_q[u][k];
        seed_q[u][k] <= Recip[norm_q[u][k][RecipShift+:RecipIndexWidth]];

        // d = 2^32 - n T0 = ~(n T0) + 1 because n T0 < 2^32, and the one is added as T0 below
        check_lo_q[u][k] <= check_lo[u][k];
        check_hi_q[u][k] <= check_hi[u][k];
        seed_d_q[u][k] <= seed_q[u][k];
        residual_q[u][k] <= ~(ResidualWidth'(check_lo_q[u][k]) +
                              (ResidualWidth'(check_hi_q[u][k]) << CheckSplit));
        seed_dd_q[u][k] <= seed_d_q[u][k];
        seed_hi_dd_q[u][k] <= seed_d_q[u][k];

        // T = rs(T0 d, 24) = rs(T0 ~(n T0) + T0, 24), the product over two stages, the high half
        // from a seed copy of its own
        refine_lo_q[u][k] <= seed_dd_q[u][k] * residual_q[u][k][MuWidth-1:0];
        refine_hi_q[u][k] <= seed_hi_dd_q[u][k] * residual_q[u][k][ResidualWidth-1:MuWidth];
        seed_ddd_q[u][k] <= seed_dd_q[u][k];
        recip_q[u][k] <= RecipWidth'((RefineWidth'(refine_lo_q[u][k]) + (RefineWidth'(refine_hi_q[u][k]) << MuWidth)
                                      + RefineWidth'(seed_ddd_q[u][k])
                                      + (RefineWidth'(1) << (RecipShiftOut - 1))) >> RecipShiftOut);
      end

      // inv_bias = sat_u(rs(T, p - 5), 16), as rs(T 2^6 >> p, 1) with the last shift in the round
      p = msb_hold_q[AtRecip][u];
      inv_shift_q[u] <= (InvWideWidth'(recip_q[u][0]) << (InvBiasShift + 1)) >> p;

      // sinr = rs(mu Tq, 17 + pq): product over two stages with the rounding constant, then shift
      sinr_lo_q[u] <= mu_hold_q[AtRecip][u] * recip_q[u][1][SinrSplit-1:0];
      sinr_hi_q[u] <= mu_hold_q[AtRecip][u] * recip_q[u][1][RecipWidth-1:SinrSplit];
      sinr_round_q[u] <= SinrProdWidth'(1) << (SinrShift - 1 + int'(rest_msb_hold_q[AtSinr-2][u]));
      sinr_prod_q[u] <= SinrProdWidth'(sinr_lo_q[u]) + (SinrProdWidth'(sinr_hi_q[u]) << SinrSplit)
          + sinr_round_q[u];
      if (done_q[TermsLatency-1]) begin
        terms_o[u].inv_bias <= active_i[u] ? inv_bias_q[u] : '0;
        if (!active_i[u]) begin
          terms_o[u].sinr <= '0;
        end else if (soft_i) begin
          terms_o[u].sinr <= SinrWidth'(mu_hold_q[HoldDepth-1][u]);
        end else if (unresolved_q[u]) begin
          terms_o[u].sinr <= '0;
        end else begin
          terms_o[u].sinr <= sinr_shift_q[u];
        end
      end
    end
  end

  if (lup_bpu_pkg::SeedDigits) begin : g_digits
    // T0 is registered beside the Booth digits of its halves for the check products, so that
    // each product starts from registers that drive few pins each. The Newton products stay
    // plain, since synthesis met the clock there by a wider margin than from digits.
    digits_t [Users-1:0][1:0] check_lo_digits_q;
    digits_t [Users-1:0][1:0] check_hi_digits_q;

    always_ff @(posedge clk_i) begin
      for (int u = 0; u < Users; u++) begin
        for (int k = 0; k < 2; k++) begin
          logic [MuWidth-1:0] seed;
          seed = Recip[norm_q[u][k][RecipShift+:RecipIndexWidth]];
          check_lo_digits_q[u][k] <= booth_digits(seed[CheckSplit-1:0]);
          check_hi_digits_q[u][k] <= booth_digits(seed[MuWidth-1:CheckSplit]);
        end
      end
    end

    always_comb begin
      for (int u = 0; u < Users; u++) begin
        for (int k = 0; k < 2; k++) begin
          check_lo[u][k] = booth_product(norm_d_q[u][k], check_lo_digits_q[u][k]);
          check_hi[u][k] = booth_product(norm_d_q[u][k], check_hi_digits_q[u][k]);
        end
      end
    end

    // The round adds one to the low 17 bits only, since any higher bit saturates, and the SINR
    // shift takes its constant part apart from the shift by the leading one.
    logic [Users-1:0] inv_high_q;
    logic [Users-1:0][InvLowWidth-1:0] inv_low_q;

    always_ff @(posedge clk_i) begin
      for (int u = 0; u < Users; u++) begin
        inv_high_q[u] <= |inv_shift_q[u][InvWideWidth-1:InvLowWidth];
        inv_low_q[u] <= InvLowWidth'(({1'b0, inv_shift_q[u][InvLowWidth-1:0]} + (InvLowWidth + 1)'(1)) >> 1);
        inv_bias_sat_q[u] <= inv_high_q[u] || inv_low_q[u][MuWidth];
        inv_bias_q[u] <= inv_high_q[u] || inv_low_q[u][MuWidth] ? '1 : inv_low_q[u][MuWidth-1:0];
        sinr_shift_q[u] <= SinrWidth'((sinr_prod_q[u] >> SinrShift) >> rest_msb_hold_q[AtSinr][u]);
      end
    end
  end else begin : g_values
    logic [Users-1:0][InvWideWidth-1:0] inv_wide_q;

    always_comb begin
      for (int u = 0; u < Users; u++) begin
        for (int k = 0; k < 2; k++) begin
          check_lo[u][k] = norm_d_q[u][k] * seed_q[u][k][CheckSplit-1:0];
          check_hi[u][k] = norm_d_q[u][k] * seed_q[u][k][MuWidth-1:CheckSplit];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      for (int u = 0; u < Users; u++) begin
        inv_wide_q[u] <= (inv_shift_q[u] + InvWideWidth'(1)) >> 1;
        inv_bias_sat_q[u] <= |inv_wide_q[u][InvWideWidth-1:MuWidth];
        inv_bias_q[u] <= |inv_wide_q[u][InvWideWidth-1:MuWidth] ? '1 : inv_wide_q[u][MuWidth-1:0];
        sinr_shift_q[u] <= SinrWidth'(sinr_prod_q[u] >> (SinrShiftWidth'(SinrShift) + SinrShiftWidth'(rest_msb_hold_q[AtSinr][u])));
      end
    end
  end

  // test 3 beside the reciprocals, every product and wide add in a stage of its own, and the
  // tests of a job without soft input joined ahead of the terms
  always_ff @(posedge clk_i) begin
    for (int u = 0; u < Users; u++) begin
      logic [MuWidth-1:0] mu;
      mu = mu_hold_q[0][u];
      q_abs_q[u] <= mu[MuWidth-1] ? mu[QWidth-1:0] : QWidth'((1 << QWidth) - int'(mu[QWidth-1:0]));
      q_far_q[u] <= int'(mu) < (1 << QWidth) - int'(QNear) ||
          int'(mu) > (1 << QWidth) + int'(QNear);
      q_square_q[u] <= q_abs_q[u] * q_abs_q[u];
      q_far_d_q[u] <= q_far_q[u];
      for (int k = 0; k < 2; k++) begin
        logic signed [XSquareIn-1:0] part;
        part = k == 0 ? x_q[u].re[XSquareIn-1:0] : x_q[u].im[XSquareIn-1:0];
        x_square_q[u][k] <= XSquareWidth'(part * part);
      end
      x_big_q[u] <= !(&x_q[u].re[XWidth-1:XSquareIn-1] || !(|x_q[u].re[XWidth-1:XSquareIn-1])) ||
          !(&x_q[u].im[XWidth-1:XSquareIn-1] || !(|x_q[u].im[XWidth-1:XSquareIn-1]));
      x_power_q[u] <= XPowerWidth'(x_square_q[u][0]) + XPowerWidth'(x_square_q[u][1]);
      x_big_d_q[u] <= x_big_q[u];
      x_sum_q[u] <= (XSumWidth'(x_power_q[u]) << XPowerShift) +
          (q_far_d_q[u] ? XSumWidth'(3) << QSquareMaxAt : XSumWidth'(q_square_q[u]));
      x_big_dd_q[u] <= x_big_d_q[u];
      unresolved_q[u] <= floored_q[u] || over_q[u] || x_big_dd_q[u] ||
          x_sum_q[u] > XSumWidth'(1) << XSumLimitAt;
    end
  end

  // saturations of active users, inv_bias only
  logic [UserCntWidth-1:0] sat_count;

  assign sat_count = UserCntWidth'($countones(inv_bias_sat_q & active_i));

  // S = sum of |W|^2 over the antennas, exact
  localparam int unsigned SquareWidth = 2 * SampleWidth;
  localparam int unsigned PowerSumWidth = SquareWidth + AntIdxWidth;

  logic [Users-1:0][  SquareWidth-2:0] w_square_re_q;
  logic [Users-1:0][  SquareWidth-2:0] w_square_im_q;
  logic [Users-1:0][  SquareWidth-1:0] w_square_q;
  logic [Users-1:0][PowerSumWidth-1:0] w_power_q;

  always_ff @(posedge clk_i) begin
    for (int u = 0; u < Users; u++) begin
      w_square_re_q[u] <= (SquareWidth - 1)'(w_q[u].re * w_q[u].re);
      w_square_im_q[u] <= (SquareWidth - 1)'(w_q[u].im * w_q[u].im);
      w_square_q[u] <= valid_q[1] ? SquareWidth'(w_square_re_q[u]) + SquareWidth'(w_square_im_q[u]) : '0;
      w_power_q[u] <= (first_q[2] ? '0 : w_power_q[u]) + PowerSumWidth'(w_square_q[u]);
    end
  end

  // T of the users' unit columns, the other users' entries only
  t_block_t t_q;

  always_ff @(posedge clk_i) begin
    for (int u = 0; u < Users; u++) begin
      for (int j = 0; j < Users; j++) begin
        if (row_valid_i && row_first_i) begin
          t_q[u][j] <= '0;
        end else if (unit_valid_i && unit_index_i == UserIdxWidth'(j)) begin
          t_q[u][j] <= active_i[u] && active_i[j] && u != j ? t_entry_t'(w_i[u]) : '0;
        end
      end
    end
  end

  // Sum of Tc[u][j] over the other unit columns j < C, the interference columns' included, in
  // step with w_q. Each user has its own copies of the clear and of the choice of its columns.
  (* keep = "true" *)logic  [Users-1:0] t_clear_q;
  (* keep = "true" *)logic  [Users-1:0] t_take_q;
  gain_t [Users-1:0] t_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t_clear_q <= '0;
      t_take_q  <= '0;
    end else begin
      for (int u = 0; u < Users; u++) begin
        t_clear_q[u] <= row_valid_i && row_first_i;
        t_take_q[u]  <= unit_valid_i && unit_index_i != UserIdxWidth'(u);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int u = 0; u < Users; u++) begin
      if (t_clear_q[u]) begin
        t_sum_q[u] <= '0;
      end else if (t_take_q[u]) begin
        t_sum_q[u].re <= t_sum_q[u].re + GainWidth'(w_q[u].re);
        t_sum_q[u].im <= t_sum_q[u].im + GainWidth'(w_q[u].im);
      end
    end
  end

  // n = sat_u(rs(N0 S + 2^6 P, 24), 24), one user a cycle: N0 S over two stages, then the sum.
  // The walk starts WalkWait cycles after the last unit column, when the PEs' power sums are
  // complete and x of every user is known.
  localparam int unsigned WalkWait = 6;
  localparam int unsigned NoiseSplit = NoiseWidth / 2;
  localparam int unsigned PowerSplit = (PowerSumWidth + 1) / 2;
  localparam int unsigned PartWidth = NoiseSplit + PowerSplit;
  localparam int unsigned ProductWidth = NoiseWidth + PowerSumWidth;
  localparam int unsigned NoiseSumWidth = ProductWidth + 1;
  localparam int unsigned NoiseShift = 24;
  localparam int unsigned PowerShift = 6;
  localparam int unsigned NoiseStages = 4;

  logic [WalkWait-1:0] unit_last_q;
  logic step_busy_q;
  logic [UserIdxWidth-1:0] step_user_q;
  logic [NoiseStages-1:0] noise_valid_q;
  logic [NoiseStages-1:0][UserIdxWidth-1:0] noise_user_q;
  logic [PowerSumWidth-1:0] pick_power_q;
  logic [lup_bpu_pkg::PowerWidth-1:0] pick_unit_q;
  logic [lup_bpu_pkg::PowerWidth-1:0] unit_power_q;
  logic [lup_bpu_pkg::PowerWidth-1:0] unit_power_qq;
  logic [3:0][PartWidth-1:0] noise_part_q;
  logic [ProductWidth-1:0] noise_product_q;
  logic [NoiseSumWidth-NoiseShift-1:0] noise_sum_q;
  logic [Users-1:0][NoiseTermWidth-1:0] n_q;
  logic [UserCntWidth-1:0] n_sat_q;
  logic n_done;
  logic [NoiseWidth-1:0] noise_q;

  // N0 is steady through a matrix, so its register costs no cycle
  always_ff @(posedge clk_i) begin
    noise_q <= noise_i;
    pick_power_q <= w_power_q[step_user_q];
    pick_unit_q <= power_i[step_user_q];
    unit_power_q <= pick_unit_q;
    unit_power_qq <= unit_power_q;
    noise_part_q[0] <= noise_q[NoiseSplit-1:0] * pick_power_q[PowerSplit-1:0];
    noise_part_q[1] <= noise_q[NoiseWidth-1:NoiseSplit] * pick_power_q[PowerSplit-1:0];
    noise_part_q[2] <= noise_q[NoiseSplit-1:0] * PowerSplit'(pick_power_q[PowerSumWidth-1:PowerSplit]);
    noise_part_q[3] <= noise_q[NoiseWidth-1:NoiseSplit] * PowerSplit'(pick_power_q[PowerSumWidth-1:PowerSplit]);
    noise_product_q <= ProductWidth'(noise_part_q[0]) + (ProductWidth'(noise_part_q[1]) << NoiseSplit)
        + (ProductWidth'(noise_part_q[2]) << PowerSplit)
        + (ProductWidth'(noise_part_q[3]) << (NoiseSplit + PowerSplit));
    noise_sum_q <= (NoiseSumWidth - NoiseShift)'((NoiseSumWidth'(noise_product_q) +
        (NoiseSumWidth'(unit_power_qq) << PowerShift) + NoiseSumWidth'(1 << (NoiseShift - 1))) >>
        NoiseShift);
  end

  logic [NoiseSumWidth-NoiseShift-1:0] noise_shifted;
  logic noise_sat;
  logic [UserIdxWidth-1:0] noise_user;

  assign noise_shifted = noise_sum_q;
  assign noise_sat = |noise_shifted[NoiseSumWidth-NoiseShift-1:NoiseTermWidth];
  assign noise_user = noise_user_q[NoiseStages-1];
  assign n_done = noise_valid_q[NoiseStages-1] && noise_user == UserIdxWidth'(Users - 1);

  // Test 4 in the walk, beside the noise term of the same user: d = x - sum of Tc, s21, in the
  // cycle after the user's step, its squares, their sum, and the test at the register of n,
  // |d|^2 > max(2^4 n, 2^22) with n the formula's value. A part of d outside s15 passes the
  // test whatever the rest, so only the low 15 bits of each part are squared.
  localparam int unsigned DWidth = GainWidth + 1;
  localparam int unsigned DSquareIn = 15;
  localparam int unsigned DSquareWidth = 2 * DSquareIn - 1;
  localparam int unsigned DPowerWidth = DSquareWidth + 1;
  localparam int unsigned DNoiseShift = 4;
  localparam int unsigned DFloorAt = 22;

  typedef struct packed {
    logic signed [DWidth-1:0] re;
    logic signed [DWidth-1:0] im;
  } d_t;

  d_t d_q;
  logic [1:0][DSquareWidth-1:0] d_square_q;
  logic d_big_q;
  logic [DPowerWidth-1:0] d_power_q;
  logic d_big_d_q;
  logic d_unresolved;

  always_ff @(posedge clk_i) begin
    d_q.re <= DWidth'(x_q[noise_user_q[0]].re) - DWidth'(t_sum_q[noise_user_q[0]].re);
    d_q.im <= DWidth'(x_q[noise_user_q[0]].im) - DWidth'(t_sum_q[noise_user_q[0]].im);
    d_square_q[0] <= DSquareWidth'(signed'(d_q.re[DSquareIn-1:0]) * signed'(d_q.re[DSquareIn-1:0]));
    d_square_q[1] <= DSquareWidth'(signed'(d_q.im[DSquareIn-1:0]) * signed'(d_q.im[DSquareIn-1:0]));
    d_big_q <= !(&d_q.re[DWidth-1:DSquareIn-1] || !(|d_q.re[DWidth-1:DSquareIn-1])) ||
        !(&d_q.im[DWidth-1:DSquareIn-1] || !(|d_q.im[DWidth-1:DSquareIn-1]));
    d_power_q <= DPowerWidth'(d_square_q[0]) + DPowerWidth'(d_square_q[1]);
    d_big_d_q <= d_big_q;
  end

  // a saturated n is the largest term already, so its low bits need no test
  assign d_unresolved = d_big_d_q || (d_power_q > DPowerWidth'(1) << DFloorAt &&
      d_power_q > DPowerWidth'(noise_shifted[NoiseTermWidth-1:0]) << DNoiseShift);

  // A user whose own pivot is floored, or that another test finds unresolved, takes the largest
  // n, because its filter row does not resolve its symbol and the formula's value says nothing of
  // its SINR. Only the formula's saturation counts.
  always_ff @(posedge clk_i) begin
    if (noise_valid_q[NoiseStages-1]) begin
      if (!active_i[noise_user]) begin
        n_q[noise_user] <= '0;
      end else if (noise_sat || floored_q[noise_user] || over_q[noise_user] || d_unresolved) begin
        n_q[noise_user] <= '1;
      end else begin
        n_q[noise_user] <= noise_shifted[NoiseTermWidth-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_last_q <= '0;
      step_busy_q <= 1'b0;
      step_user_q <= '0;
      noise_valid_q <= '0;
      noise_user_q <= '0;
      n_sat_q <= '0;
    end else begin
      unit_last_q <= {unit_last_q[WalkWait-2:0], unit_last_i};
      if (unit_last_q[WalkWait-1]) begin
        step_busy_q <= 1'b1;
        step_user_q <= '0;
      end else if (step_busy_q) begin
        step_user_q <= step_user_q + UserIdxWidth'(1);
        if (step_user_q == UserIdxWidth'(Users - 1)) begin
          step_busy_q <= 1'b0;
        end
      end
      noise_valid_q <= {noise_valid_q[NoiseStages-2:0], step_busy_q};
      noise_user_q  <= {noise_user_q[NoiseStages-2:0], step_user_q};
      if (unit_last_q[WalkWait-1]) begin
        n_sat_q <= '0;
      end else if (noise_valid_q[NoiseStages-1] && active_i[noise_user] && noise_sat) begin
        n_sat_q <= n_sat_q + UserCntWidth'(1);
      end
    end
  end

  always_comb begin
    soft_terms_o.t = t_q;
    soft_terms_o.n = n_q;
  end

  // a soft-input matrix's terms wait for both mu and n
  logic mu_done;
  logic mu_ready_q;
  logic n_ready_q;
  logic soft_fire;
  logic [UserCntWidth-1:0] bias_sat_q;

  assign mu_done   = done_q[TermsLatency-1];
  assign soft_fire = soft_i && (mu_done || mu_ready_q) && (n_done || n_ready_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      term_valid_q <= '0;
      first_q <= '0;
      last_q <= '0;
      acc_first_q <= '0;
      x_valid_q <= '0;
      x_term_valid_q <= '0;
      x_first_q <= '0;
      x_acc_init_q <= '0;
      done_q <= '0;
      terms_valid_o <= 1'b0;
      sat_count_o <= '0;
      mu_ready_q <= 1'b0;
      n_ready_q <= 1'b0;
      bias_sat_q <= '0;
    end else begin
      valid_q <= {valid_q[FrontDepth-4:0], row_valid_i};
      term_valid_q <= {Users{valid_q[FrontDepth-3]}};
      first_q <= {first_q[FrontDepth-2:0], row_valid_i && row_first_i};
      last_q <= {last_q[FrontDepth-2:0], row_valid_i && row_last_i};
      acc_first_q <= {Users{first_q[FrontDepth-2]}};
      x_valid_q[0] <= valid_q[FrontDepth-3];
      x_first_q[0] <= first_q[FrontDepth-3];
      for (int s = 1; s < GainDelay; s++) begin
        x_valid_q[s] <= x_valid_q[s-1];
        x_first_q[s] <= x_first_q[s-1];
      end
      x_term_valid_q <= {Users{x_valid_q[GainDelay-1]}};
      x_acc_init_q <= {Users{x_first_q[GainDelay-1]}};
      done_q <= {done_q[TermsLatency-2:0], last_q[FrontDepth-1]};
      if (soft_i) begin
        terms_valid_o <= soft_fire;
        sat_count_o <= soft_fire ? (UserCntWidth + 1)'(mu_done ? sat_count : bias_sat_q) +
            (UserCntWidth + 1)'(n_done && active_i[noise_user] && noise_sat) + (UserCntWidth + 1)'(n_sat_q) : '0;
      end else begin
        terms_valid_o <= mu_done;
        sat_count_o   <= mu_done ? (UserCntWidth + 1)'(sat_count) : '0;
      end
      if (soft_fire) begin
        mu_ready_q <= 1'b0;
        n_ready_q  <= 1'b0;
      end else begin
        mu_ready_q <= soft_i && (mu_done || mu_ready_q);
        n_ready_q  <= soft_i && (n_done || n_ready_q);
      end
      if (mu_done) begin
        bias_sat_q <= sat_count;
      end
    end
  end

  // assertions
  first_before_last_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_valid_i && row_last_i |-> !row_first_i);

  terms_pulse_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) terms_valid_o |=> !terms_valid_o);

  unit_rows_after_w_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unit_valid_i |-> soft_i && !row_valid_i);

  one_noise_walk_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unit_last_q[WalkWait-1] |-> !step_busy_q);

  for (genvar u = 0; u < Users; u++) begin : g_mu_positive
    mu_positive_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) done_q[MuStage] |-> mu_q[u] != '0);
  end

  // the floor flags belong to the matrix whose noise terms are being formed
  floored_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |noise_valid_q |-> $stable(floored_i));

  for (genvar u = 0; u < Users; u++) begin : g_floored_noise
    floored_noise_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      terms_valid_o && soft_i && active_i[u] && floored_q[u] |-> soft_terms_o.n[u] == '1);
  end

  // the walk takes x of its first user only once the last product is in
  x_before_walk_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_q[XStage-1] |-> !noise_valid_q[0]);

  for (genvar u = 0; u < Users; u++) begin : g_unresolved
    // the far flag of mu stands for q^2 > 3 2^28
    q_far_exact_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_q[XStage+2] |-> q_far_d_q[u] == (q_square_q[u] > QSquareWidth'(3) << QSquareMaxAt));

    unresolved_plain_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      terms_valid_o && !soft_i && active_i[u] && $past(
        unresolved_q[u]
    ) |-> terms_o[u].sinr == '0);

    unresolved_walk_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      noise_valid_q[NoiseStages-1] && noise_user == UserIdxWidth'(u) && active_i[u] && d_unresolved
      |=> n_q[u] == '1);

    unresolved_soft_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      terms_valid_o && soft_i && active_i[u] && over_q[u] |-> soft_terms_o.n[u] == '1);
  end

endmodule
