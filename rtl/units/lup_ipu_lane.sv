module lup_ipu_lane
  import lup_pkg::*;
  import lup_ipu_pkg::*;
(
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  logic                            s1_valid_i,
  input  logic                            s1_stride15_i,
  input  logic                            s1_pair_i,
  input  frame_blend_t                    s1_blend_i,
  input  user_vec_t    [        Bpus-1:0] s1_rows_i,
  input  term_t        [        Bpus-1:0] s1_terms_i,
  input  logic                            s2_valid_i,
  input  logic                            s3_valid_i,
  input  logic                            s3_eof_i,
  input  lane_mask_t                      s3_lane_mask_i,
  input  logic                            s4_term_valid_i,
  input  logic         [UserIdxWidth-1:0] s4_term_user_i,
  input  lane_mask_t                      s4_lane_mask_i,
  output user_vec_t    [       Lanes-1:0] w_o,
  output lane_terms_t                     terms_o
);

  localparam int unsigned DiffWidth = SampleWidth + 1;
  localparam int unsigned ProdWidth = DiffWidth + WeightWidth;
  localparam int unsigned SliceBits = (DiffWidth + 2) / 3;
  localparam int unsigned SliceWidth = SliceBits + WeightWidth;
  localparam int unsigned HighWidth = DiffWidth - 2 * SliceBits + WeightWidth;
  localparam int unsigned TermDiffWidth = SinrWidth + 1;
  localparam int unsigned TermProdWidth = TermDiffWidth + WeightWidth;
  localparam int unsigned TermSplitBits = (TermDiffWidth + 1) / 2;
  localparam int unsigned TermLowWidth = TermSplitBits + WeightWidth;
  localparam int unsigned TermHighWidth = TermDiffWidth - TermSplitBits + WeightWidth;
  localparam int unsigned WeightSplitBits = (WeightWidth + 1) / 2;
  localparam int unsigned WeightHighBits = WeightWidth - WeightSplitBits;

  // stage 2: basepoint difference of every lane
  typedef struct packed {
    logic signed [DiffWidth-1:0] re;
    logic signed [DiffWidth-1:0] im;
  } diff_t;

  // The difference is held once for each blend and is zero in the copy that the lane does not
  // use. The weighting then needs no blend select, and each copy drives one constant weight.
  user_vec_t [Lanes-1:0] s2_base_q;
  diff_t [Lanes-1:0][Users-1:0] s2_short_diff_q;
  diff_t [Lanes-1:0][Users-1:0] s2_long_diff_q;

  always_ff @(posedge clk_i) begin
    if (s1_valid_i) begin
      for (int l = 0; l < Lanes; l++) begin
        user_vec_t lower;
        user_vec_t upper;
        lower = s1_stride15_i ? s1_rows_i[long_lower(l, s1_pair_i)] : s1_rows_i[short_lower(l)];
        upper = s1_stride15_i ? s1_rows_i[pair_second(s1_pair_i)] : s1_rows_i[short_upper(l)];
        s2_base_q[l] <= lower;
        for (int u = 0; u < Users; u++) begin
          diff_t diff;
          diff.re = DiffWidth'(upper[u].re) - DiffWidth'(lower[u].re);
          diff.im = DiffWidth'(upper[u].im) - DiffWidth'(lower[u].im);
          s2_short_diff_q[l][u] <= s1_blend_i[l] == BlendShort ? diff : '0;
          s2_long_diff_q[l][u]  <= s1_blend_i[l] == BlendLong ? diff : '0;
        end
      end
    end
  end

  // stage 3: weighted difference
  // The weight multiplies three slices of the difference apart, and the next stage adds the
  // slices to the base. The carry chains of this stage then span a third of the product.
  typedef struct packed {
    logic signed [HighWidth-1:0] high;
    logic [SliceWidth-1:0] mid;
    logic [SliceWidth-1:0] low;
  } parts_t;

  typedef struct packed {
    parts_t re;
    parts_t im;
  } prod_t;

  function automatic parts_t split(logic signed [DiffWidth-1:0] diff, weight_t weight);
    parts_t parts;
    parts.high = $signed(diff[DiffWidth-1:2*SliceBits]) * $signed({1'b0, weight});
    parts.mid  = diff[2*SliceBits-1:SliceBits] * weight;
    parts.low  = diff[SliceBits-1:0] * weight;
    return parts;
  endfunction

  // at most one copy of the difference is nonzero, so the OR of both products is their sum
  function automatic parts_t weigh(logic signed [DiffWidth-1:0] short_diff,
                                   logic signed [DiffWidth-1:0] long_diff, int unsigned lane);
    return split(short_diff, WeightShort[lane%ShortStride]) |
        split(long_diff, WeightLong[lane%LongStride]);
  endfunction

  user_vec_t [Lanes-1:0] s3_base_q;
  prod_t [Lanes-1:0][Users-1:0] s3_prod_q;

  always_ff @(posedge clk_i) begin
    if (s2_valid_i) begin
      s3_base_q <= s2_base_q;
      for (int l = 0; l < Lanes; l++) begin
        for (int u = 0; u < Users; u++) begin
          s3_prod_q[l][u].re <= weigh(s2_short_diff_q[l][u].re, s2_long_diff_q[l][u].re, l);
          s3_prod_q[l][u].im <= weigh(s2_short_diff_q[l][u].im, s2_long_diff_q[l][u].im, l);
        end
      end
    end
  end

  // stage 4: rounded interpolated row, invalid lanes masked
  function automatic logic signed [SampleWidth-1:0] blend(logic signed [SampleWidth-1:0] base,
                                                          parts_t prod);
    logic signed [ProdWidth+1:0] sum;
    sum = (ProdWidth + 2)'(base) * (2 ** WeightShift) +
          (ProdWidth + 2)'(prod.high) * (2 ** (2 * SliceBits)) +
          (ProdWidth + 2)'(prod.mid) * (2 ** SliceBits) + (ProdWidth + 2)'(prod.low) +
          (ProdWidth + 2)'(2 ** (WeightShift - 1));
    return SampleWidth'(sum >>> WeightShift);
  endfunction

  user_vec_t [Lanes-1:0] w_q;

  always_ff @(posedge clk_i) begin
    if (s3_valid_i) begin
      for (int l = 0; l < Lanes; l++) begin
        for (int u = 0; u < Users; u++) begin
          if (s3_lane_mask_i[l]) begin
            w_q[l][u].re <= blend(s3_base_q[l][u].re, s3_prod_q[l][u].re);
            w_q[l][u].im <= blend(s3_base_q[l][u].im, s3_prod_q[l][u].im);
          end else begin
            w_q[l][u] <= '0;
          end
        end
      end
    end
  end

  assign w_o = w_q;

  // terms: one user per cycle during the first samples of the frame
  // The terms are needed only at the frame's end, so their weighting takes two stages. The
  // weight's upper and lower bits multiply each half of the difference apart in stage 3, and
  // stage 4 joins the four products into the two parts of the blend.
  typedef struct packed {
    logic signed [TermDiffWidth-1:0] inv_bias;
    logic signed [TermDiffWidth-1:0] sinr;
  } term_diff_t;

  typedef struct packed {
    logic signed [TermHighWidth-WeightSplitBits-1:0] high_upper;
    logic signed [TermHighWidth-WeightHighBits-1:0]  high_lower;
    logic [TermLowWidth-WeightSplitBits-1:0]         low_upper;
    logic [TermLowWidth-WeightHighBits-1:0]          low_lower;
  } term_quarters_t;

  typedef struct packed {
    logic signed [TermHighWidth-1:0] high;
    logic [TermLowWidth-1:0] low;
  } term_parts_t;

  typedef struct packed {
    term_quarters_t inv_bias;
    term_quarters_t sinr;
  } term_quarter_prod_t;

  typedef struct packed {
    term_parts_t inv_bias;
    term_parts_t sinr;
  } term_prod_t;

  term_t [Lanes-1:0] term_base_s2_q;
  term_diff_t [Lanes-1:0] term_diff_s2_q;
  frame_blend_t term_blend_s2_q;
  term_t [Lanes-1:0] term_base_s3_q;
  term_quarter_prod_t [Lanes-1:0] term_quarters_s3_q;
  term_t [Lanes-1:0] term_base_s4_q;
  term_prod_t [Lanes-1:0] term_prod_s4_q;
  lane_terms_t terms_work_q;
  lane_terms_t terms_q;

  function automatic term_quarters_t split_term(logic signed [TermDiffWidth-1:0] diff,
                                                weight_t weight);
    term_quarters_t quarters;
    logic signed [TermDiffWidth-TermSplitBits-1:0] high;
    logic [TermSplitBits-1:0] low;
    logic [WeightHighBits-1:0] upper;
    logic [WeightSplitBits-1:0] lower;
    high = diff[TermDiffWidth-1:TermSplitBits];
    low = diff[TermSplitBits-1:0];
    upper = weight[WeightWidth-1:WeightSplitBits];
    lower = weight[WeightSplitBits-1:0];
    quarters.high_upper = high * $signed({1'b0, upper});
    quarters.high_lower = high * $signed({1'b0, lower});
    quarters.low_upper = low * upper;
    quarters.low_lower = low * lower;
    return quarters;
  endfunction

  function automatic term_quarters_t weigh_term(logic signed [TermDiffWidth-1:0] diff, blend_e mode,
                                                int unsigned lane);
    case (mode)
      BlendShort: return split_term(diff, WeightShort[lane%ShortStride]);
      BlendLong: return split_term(diff, WeightLong[lane%LongStride]);
      default: return '0;
    endcase
  endfunction

  function automatic term_parts_t join_term(term_quarters_t quarters);
    term_parts_t parts;
    parts.high = TermHighWidth'(quarters.high_upper) * (2 ** WeightSplitBits) +
        TermHighWidth'(quarters.high_lower);
    parts.low = TermLowWidth'(quarters.low_upper) * (2 ** WeightSplitBits) +
        TermLowWidth'(quarters.low_lower);
    return parts;
  endfunction

  always_ff @(posedge clk_i) begin
    if (s1_valid_i) begin
      term_blend_s2_q <= s1_blend_i;
    end
    for (int l = 0; l < Lanes; l++) begin
      term_t lower;
      term_t upper;
      lower = s1_stride15_i ? s1_terms_i[long_lower(l, s1_pair_i)] : s1_terms_i[short_lower(l)];
      upper = s1_stride15_i ? s1_terms_i[pair_second(s1_pair_i)] : s1_terms_i[short_upper(l)];
      term_base_s2_q[l] <= lower;
      term_diff_s2_q[l].inv_bias <= TermDiffWidth'(upper.inv_bias) - TermDiffWidth'(lower.inv_bias);
      term_diff_s2_q[l].sinr <= TermDiffWidth'(upper.sinr) - TermDiffWidth'(lower.sinr);
      term_base_s3_q[l] <= term_base_s2_q[l];
      term_quarters_s3_q[l].inv_bias <= weigh_term(
          term_diff_s2_q[l].inv_bias, term_blend_s2_q[l], l
      );
      term_quarters_s3_q[l].sinr <= weigh_term(term_diff_s2_q[l].sinr, term_blend_s2_q[l], l);
      term_base_s4_q[l] <= term_base_s3_q[l];
      term_prod_s4_q[l].inv_bias <= join_term(term_quarters_s3_q[l].inv_bias);
      term_prod_s4_q[l].sinr <= join_term(term_quarters_s3_q[l].sinr);
    end
  end

  function automatic logic [SinrWidth-1:0] blend_term(logic [SinrWidth-1:0] base,
                                                      term_parts_t prod);
    logic signed [TermProdWidth+1:0] sum;
    sum = (TermProdWidth + 2)'({1'b0, base}) * (2 ** WeightShift) +
          (TermProdWidth + 2)'(prod.high) * (2 ** TermSplitBits) + (TermProdWidth + 2)'(prod.low) +
          (TermProdWidth + 2)'(2 ** (WeightShift - 1));
    return SinrWidth'(sum >>> WeightShift);
  endfunction

  // stage 5: the lane's terms of the user, written a stage after the samples
  always_ff @(posedge clk_i) begin
    if (s4_term_valid_i) begin
      for (int l = 0; l < Lanes; l++) begin
        if (s4_lane_mask_i[l]) begin
          terms_work_q[l][s4_term_user_i].inv_bias <= TermWidth'(blend_term(
              SinrWidth'(term_base_s4_q[l].inv_bias), term_prod_s4_q[l].inv_bias
          ));
          terms_work_q[l][s4_term_user_i].sinr <= blend_term(
              term_base_s4_q[l].sinr, term_prod_s4_q[l].sinr
          );
        end else begin
          terms_work_q[l][s4_term_user_i] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_i && s3_eof_i) begin
      terms_q <= terms_work_q;
    end
  end

  assign terms_o = terms_q;

  // assertions
  // verilog_format: off
  for (genvar l = 0; l < Lanes; l++) begin : g_check
    blend_known_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_valid_i |-> s1_blend_i[l] inside {BlendNone, BlendShort, BlendLong})
    else $error("lup_ipu_lane: lane %0d with an unknown blend", l);

    if (l == 0 || l == Lanes - 1) begin : g_edge
      edge_unblended_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        s1_valid_i |-> s1_blend_i[l] == BlendNone)
      else $error("lup_ipu_lane: edge lane %0d blended", l);
    end
  end

  // no term is written in the cycle that an eof takes the terms
  terms_before_eof_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s4_term_valid_i |-> !(s3_valid_i && s3_eof_i))
  else $error("lup_ipu_lane: terms written as the frame's eof takes them");
  // verilog_format: on

endmodule
