module lup_llr_lane
  import lup_pkg::*;
#(
  parameter int unsigned LevelWidth  = 17,
  parameter int unsigned LoadStages  = 6,
  parameter int unsigned BitIdxWidth = 3,
  parameter int unsigned Llrs        = 1
) (
  input  logic                                        clk_i,
  input  logic                                        rst_ni,
  input  cplx16_t                                     x_i,
  input  term_t                                       term_i,
  input  logic        [            1:0]               modulation_i,
  input  logic        [ LoadStages-1:0]               load_i,
  input  logic                                        step_i,
  input  logic        [BitIdxWidth-1:0]               bit_i,
  input  logic signed [ LevelWidth-1:0]               level_i,
  output logic        [            1:0]               sat_z_o,
  output logic        [            1:0]               sat_v_o,
  output logic        [       Llrs-1:0][LlrWidth-1:0] llr_o,
  output logic        [       Llrs-1:0]               sat_llr_o
);

  localparam int unsigned ConstWidth = 16;
  localparam int unsigned ZProdWidth = EqOutWidth + ConstWidth + 1;
  localparam int unsigned GProdWidth = SinrWidth + ConstWidth;
  localparam int unsigned ZShift = 12;
  localparam int unsigned VShift = 15;
  localparam int unsigned GShift = 14;
  localparam int unsigned LlrShift = 14;
  localparam int unsigned GWidth = GProdWidth - GShift;
  localparam int unsigned GSplit = 13;
  localparam int unsigned PartWidth = LevelWidth + GSplit + 1;
  localparam int unsigned SumWidth = LevelWidth + GWidth + 1;
  localparam int unsigned ShiftedWidth = SumWidth - LlrShift;
  localparam int unsigned AbsWidth = LevelWidth + 1;

  localparam logic [3:0][ConstWidth-1:0] ScaleC = {16'd53405, 16'd26545, 16'd12953, 16'd5793};
  localparam logic [3:0][ConstWidth-1:0] ScaleK = {16'd386, 16'd1560, 16'd6554, 16'd32768};

  function automatic logic signed [EqOutWidth-1:0] saturate16(logic signed [ZProdWidth-1:0] value,
                                                              output logic saturated);
    saturated = 1'b1;
    if (value > (2 ** (EqOutWidth - 1)) - 1) begin
      return EqOutWidth'((2 ** (EqOutWidth - 1)) - 1);
    end
    if (value < -(2 ** (EqOutWidth - 1))) begin
      return EqOutWidth'(-(2 ** (EqOutWidth - 1)));
    end
    saturated = 1'b0;
    return value[EqOutWidth-1:0];
  endfunction

  function automatic logic signed [LlrWidth-1:0] saturate8(logic signed [ShiftedWidth-1:0] value,
                                                           output logic saturated);
    saturated = 1'b1;
    if (value > (2 ** (LlrWidth - 1)) - 1) begin
      return LlrWidth'((2 ** (LlrWidth - 1)) - 1);
    end
    if (value < -(2 ** (LlrWidth - 1))) begin
      return LlrWidth'(-(2 ** (LlrWidth - 1)));
    end
    saturated = 1'b0;
    return value[LlrWidth-1:0];
  endfunction

  // per-user operands, loaded with the first bit of each user
  cplx16_t x_s1;
  logic [TermWidth-1:0] inv_bias_s1;
  logic [SinrWidth-1:0] sinr_s1;
  logic [ConstWidth-1:0] scale_c_s1;
  logic [ConstWidth-1:0] scale_k_s1;

  always_ff @(posedge clk_i) begin
    if (load_i[0]) begin
      x_s1        <= x_i;
      inv_bias_s1 <= term_i.inv_bias;
      sinr_s1     <= term_i.sinr;
      scale_c_s1  <= ScaleC[modulation_i];
      scale_k_s1  <= ScaleK[modulation_i];
    end
  end

  // unbiasing and LLR scale products
  logic signed [ZProdWidth-1:0] z_prod_re_s2;
  logic signed [ZProdWidth-1:0] z_prod_im_s2;
  logic [GProdWidth-1:0] g_prod_s2;
  logic [ConstWidth-1:0] scale_c_s2;

  always_ff @(posedge clk_i) begin
    if (load_i[1]) begin
      z_prod_re_s2 <= x_s1.re * $signed({1'b0, inv_bias_s1});
      z_prod_im_s2 <= x_s1.im * $signed({1'b0, inv_bias_s1});
      g_prod_s2    <= sinr_s1 * scale_k_s1;
      scale_c_s2   <= scale_c_s1;
    end
  end

  // z and g
  logic signed [EqOutWidth-1:0] z_re_s3;
  logic signed [EqOutWidth-1:0] z_im_s3;
  logic [GWidth-1:0] g_s3;
  logic [ConstWidth-1:0] scale_c_s3;
  logic [GWidth-1:0] g_rounded;

  assign g_rounded = GWidth'((g_prod_s2 + GProdWidth'(2 ** (GShift - 1))) >> GShift);

  always_ff @(posedge clk_i) begin
    if (load_i[2]) begin
      logic sat_re;
      logic sat_im;
      z_re_s3    <= saturate16((z_prod_re_s2 + ZProdWidth'(2 ** (ZShift - 1))) >>> ZShift, sat_re);
      z_im_s3    <= saturate16((z_prod_im_s2 + ZProdWidth'(2 ** (ZShift - 1))) >>> ZShift, sat_im);
      sat_z_o    <= {sat_re, sat_im};
      g_s3       <= g_rounded;
      scale_c_s3 <= scale_c_s2;
    end
  end

  // constellation scaling
  logic signed [ZProdWidth-1:0] v_prod_re_s4;
  logic signed [ZProdWidth-1:0] v_prod_im_s4;
  logic [GWidth-1:0] g_s4;

  always_ff @(posedge clk_i) begin
    if (load_i[3]) begin
      v_prod_re_s4 <= z_re_s3 * $signed({1'b0, scale_c_s3});
      v_prod_im_s4 <= z_im_s3 * $signed({1'b0, scale_c_s3});
      g_s4         <= g_s3;
    end
  end

  logic signed [EqOutWidth-1:0] v_re_s5;
  logic signed [EqOutWidth-1:0] v_im_s5;
  logic [GWidth-1:0] g_s5;

  always_ff @(posedge clk_i) begin
    if (load_i[4]) begin
      logic sat_re;
      logic sat_im;
      v_re_s5 <= saturate16((v_prod_re_s4 + ZProdWidth'(2 ** (VShift - 1))) >>> VShift, sat_re);
      v_im_s5 <= saturate16((v_prod_im_s4 + ZProdWidth'(2 ** (VShift - 1))) >>> VShift, sat_im);
      sat_v_o <= {sat_re, sat_im};
      g_s5    <= g_s4;
    end
  end

  // piecewise-linear recursion, I axis on even bits and Q axis on odd bits
  logic signed [LevelWidth-1:0] t_re_q;
  logic signed [LevelWidth-1:0] t_im_q;
  logic signed [LevelWidth-1:0] t_s6[Llrs];
  // g for each LLR product of its own, because the pair's products on one copy miss the clock
  (* keep = "true" *) logic [Llrs-1:0][GWidth-1:0] g_s6;
  logic [AbsWidth-1:0] re_abs;
  logic [AbsWidth-1:0] im_abs;
  logic signed [AbsWidth-1:0] re_next;
  logic signed [AbsWidth-1:0] im_next;

  assign re_abs  = t_re_q[LevelWidth-1] ? -AbsWidth'(t_re_q) : AbsWidth'(t_re_q);
  assign im_abs  = t_im_q[LevelWidth-1] ? -AbsWidth'(t_im_q) : AbsWidth'(t_im_q);
  assign re_next = AbsWidth'(level_i) - $signed(re_abs);
  assign im_next = AbsWidth'(level_i) - $signed(im_abs);

  always_ff @(posedge clk_i) begin
    if (load_i[5]) begin
      g_s6 <= {Llrs{g_s5}};
    end
  end

  if (Llrs == 1) begin : g_serial
    // one bit a cycle, the two axes in turn
    always_ff @(posedge clk_i) begin
      if (load_i[5]) begin
        t_re_q  <= LevelWidth'(v_re_s5);
        t_im_q  <= LevelWidth'(v_im_s5);
        t_s6[0] <= LevelWidth'(v_re_s5);
      end else if (bit_i == BitIdxWidth'(1)) begin
        t_s6[0] <= t_im_q;
      end else if (step_i) begin
        if (bit_i[0]) begin
          t_s6[0] <= im_next[LevelWidth-1:0];
          t_im_q  <= im_next[LevelWidth-1:0];
        end else begin
          t_s6[0] <= re_next[LevelWidth-1:0];
          t_re_q  <= re_next[LevelWidth-1:0];
        end
      end
    end
  end else begin : g_pair
    // both axes of a bit pair in one cycle, so the recursion state is the operand
    always_ff @(posedge clk_i) begin
      if (load_i[5]) begin
        t_re_q <= LevelWidth'(v_re_s5);
        t_im_q <= LevelWidth'(v_im_s5);
      end else if (step_i) begin
        t_re_q <= re_next[LevelWidth-1:0];
        t_im_q <= im_next[LevelWidth-1:0];
      end
    end

    assign t_s6[0] = t_re_q;
    assign t_s6[1] = t_im_q;
  end

  for (genvar i = 0; i < Llrs; i++) begin : g_llr
    // LLR product, split into two partial products
    logic signed [PartWidth-1:0] part_lo_s7;
    logic signed [PartWidth-1:0] part_hi_s7;

    always_ff @(posedge clk_i) begin
      part_lo_s7 <= t_s6[i] * $signed({1'b0, g_s6[i][GSplit-1:0]});
      part_hi_s7 <= t_s6[i] * $signed({1'b0, g_s6[i][GWidth-1:GSplit]});
    end

    logic signed [ShiftedWidth-1:0] shifted_s8;
    logic signed [SumWidth-1:0] llr_sum;

    assign llr_sum = (SumWidth'(part_hi_s7) <<< GSplit) + SumWidth'(part_lo_s7) +
        SumWidth'(2 ** (LlrShift - 1));

    always_ff @(posedge clk_i) begin
      shifted_s8 <= ShiftedWidth'(llr_sum >>> LlrShift);
    end

    always_ff @(posedge clk_i) begin
      logic saturated;
      llr_o[i]     <= saturate8(shifted_s8, saturated);
      sat_llr_o[i] <= saturated;
    end
  end

  // assertions
  // verilog_format: off
  recursion_fits_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    step_i && bit_i >= BitIdxWidth'(3 - Llrs) |->
      (Llrs == 1 && bit_i[0] || re_next[AbsWidth-1] == re_next[AbsWidth-2]) &&
      (Llrs == 1 && !bit_i[0] || im_next[AbsWidth-1] == im_next[AbsWidth-2]))
  else $error("lup_llr_lane: recursion left %0d bits", LevelWidth);

  modulation_known_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_i[0] |-> !$isunknown(modulation_i))
  else $error("lup_llr_lane: unknown modulation");
  // verilog_format: on

endmodule
