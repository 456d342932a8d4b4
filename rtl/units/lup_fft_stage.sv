module lup_fft_stage
  import lup_pkg::*;
#(
  parameter int unsigned Stages = 6,
  parameter int unsigned Stage = 1,
  parameter int unsigned DataWidth = 18
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic signed [DataWidth-1:0] re_i,
  input  logic signed [DataWidth-1:0] im_i,
  input  logic                        butterfly_i,
  input  cplx16_t                     twiddle_i,
  input  logic                        scale_i,
  output logic signed [DataWidth-1:0] re_o,
  output logic signed [DataWidth-1:0] im_o,
  output logic        [          1:0] sat_o
);

  localparam int unsigned Delay = 2 ** (Stages - Stage);
  localparam int unsigned Sigma = Stage % 2;
  localparam int unsigned SumWidth = DataWidth + 1;
  localparam int unsigned TwiddleShift = 14;
  localparam int unsigned ProdWidth = SumWidth + SampleWidth;
  localparam int unsigned AccWidth = ProdWidth + 1;
  localparam int unsigned RoundedWidth = AccWidth - TwiddleShift;
  localparam int unsigned RotWidth = SumWidth + 1;
  localparam bit Trivial = Delay <= 2;
  localparam logic signed [DataWidth-1:0] DataMax = (2 ** (DataWidth - 1)) - 1;
  localparam logic signed [DataWidth-1:0] DataMin = -(2 ** (DataWidth - 1));

  typedef struct packed {
    logic signed [SumWidth-1:0] re;
    logic signed [SumWidth-1:0] im;
  } sum_t;

  function automatic logic signed [DataWidth-1:0] saturate_data(
      logic signed [RoundedWidth-1:0] value, output logic saturated);
    saturated = 1'b1;
    if (value > RoundedWidth'(DataMax)) begin
      return DataMax;
    end
    if (value < RoundedWidth'(DataMin)) begin
      return DataMin;
    end
    saturated = 1'b0;
    return value[DataWidth-1:0];
  endfunction

  // delay line and butterfly
  sum_t line_q[Delay];
  sum_t line_in;
  sum_t line_out;
  sum_t input_ext;
  sum_t butterfly_out;
  sum_t butterfly_out_q;

  // One select copy for each output word. The copies are kept apart in synthesis, which would
  // otherwise join the equal selects of all lanes into one register.
  localparam int unsigned SelOutRe = 0;
  localparam int unsigned SelOutIm = 1;
  localparam int unsigned SelLineRe = 2;
  localparam int unsigned SelLineIm = 3;
  localparam int unsigned SelCopies = 4;

  (* keep = "true" *) logic [SelCopies-1:0] butterfly_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      butterfly_q <= '0;
    end else begin
      butterfly_q <= {SelCopies{butterfly_i}};
    end
  end

  assign line_out = line_q[Delay-1];
  assign input_ext.re = SumWidth'(re_i);
  assign input_ext.im = SumWidth'(im_i);

  always_comb begin
    butterfly_out.re = butterfly_q[SelOutRe] ? line_out.re + input_ext.re : line_out.re;
    butterfly_out.im = butterfly_q[SelOutIm] ? line_out.im + input_ext.im : line_out.im;
    line_in.re = butterfly_q[SelLineRe] ? line_out.re - input_ext.re : input_ext.re;
    line_in.im = butterfly_q[SelLineIm] ? line_out.im - input_ext.im : input_ext.im;
  end

  always_ff @(posedge clk_i) begin
    line_q[0] <= line_in;
    for (int i = 1; i < Delay; i++) begin
      line_q[i] <= line_q[i-1];
    end
    butterfly_out_q <= butterfly_out;
  end

  // Twiddle, rounding and saturation. Each lane keeps its own twiddle and scale registers, with
  // a scale copy for each rounded word, for the same reason as the butterfly selects.
  localparam int unsigned WordRe = 0;
  localparam int unsigned WordIm = 1;

  (* keep = "true" *) logic [1:0] scale_q;
  logic signed [RoundedWidth-1:0] rounded_re_q;
  logic signed [RoundedWidth-1:0] rounded_im_q;

  if (Sigma != 0) begin : g_scale
    always_ff @(posedge clk_i) begin
      scale_q <= {2{scale_i}};
    end
  end else begin : g_no_scale
    logic unused_scale;

    assign scale_q = '0;
    assign unused_scale = scale_i;
  end

  if (Trivial) begin : g_trivial
    // twiddles of the last two stages are 1 and -j, so the product is a swap
    logic signed [RotWidth-1:0] rot_re_q;
    logic signed [RotWidth-1:0] rot_im_q;
    (* keep = "true" *) logic [1:0] rotate_q;
    logic unused_twiddle;

    always_ff @(posedge clk_i) begin
      rotate_q <= {2{twiddle_i.im[SampleWidth-1]}};
    end

    assign unused_twiddle = ^{twiddle_i.re, twiddle_i.im[SampleWidth-2:0]};

    always_ff @(posedge clk_i) begin
      if (rotate_q[0]) begin
        rot_re_q <= RotWidth'(butterfly_out_q.im);
      end else begin
        rot_re_q <= RotWidth'(butterfly_out_q.re);
      end
      if (rotate_q[1]) begin
        rot_im_q <= -RotWidth'(butterfly_out_q.re);
      end else begin
        rot_im_q <= RotWidth'(butterfly_out_q.im);
      end
    end

    if (Sigma == 0) begin : g_exact
      logic unused_scale;

      assign unused_scale = ^scale_q;

      always_ff @(posedge clk_i) begin
        rounded_re_q <= RoundedWidth'(rot_re_q);
        rounded_im_q <= RoundedWidth'(rot_im_q);
      end
    end else begin : g_halve
      always_ff @(posedge clk_i) begin
        if (scale_q[WordRe]) begin
          rounded_re_q <= RoundedWidth'(rot_re_q + RotWidth'(1)) >>> 1;
        end else begin
          rounded_re_q <= RoundedWidth'(rot_re_q);
        end
        if (scale_q[WordIm]) begin
          rounded_im_q <= RoundedWidth'(rot_im_q + RotWidth'(1)) >>> 1;
        end else begin
          rounded_im_q <= RoundedWidth'(rot_im_q);
        end
      end
    end
  end else begin : g_general
    // each product is formed as two partial products on the twiddle's bytes, summed with the
    // rounding constant in the next stage, because a full 19 x 16 product misses the clock
    localparam int unsigned SplitBit = SampleWidth / 2;
    localparam int unsigned PartWidth = SumWidth + SplitBit + 1;

    (* keep = "true" *) cplx16_t twiddle_q;
    logic signed [PartWidth-1:0] rr_lo_q;
    logic signed [PartWidth-1:0] rr_hi_q;
    logic signed [PartWidth-1:0] ii_lo_q;
    logic signed [PartWidth-1:0] ii_hi_q;
    logic signed [PartWidth-1:0] ri_lo_q;
    logic signed [PartWidth-1:0] ri_hi_q;
    logic signed [PartWidth-1:0] ir_lo_q;
    logic signed [PartWidth-1:0] ir_hi_q;
    logic signed [SplitBit:0] twiddle_re_lo;
    logic signed [SplitBit:0] twiddle_im_lo;
    logic signed [SplitBit-1:0] twiddle_re_hi;
    logic signed [SplitBit-1:0] twiddle_im_hi;
    logic signed [AccWidth-1:0] round_const;
    logic signed [AccWidth-1:0] acc_re;
    logic signed [AccWidth-1:0] acc_im;

    always_ff @(posedge clk_i) begin
      twiddle_q <= twiddle_i;
    end

    assign twiddle_re_lo = $signed({1'b0, twiddle_q.re[SplitBit-1:0]});
    assign twiddle_im_lo = $signed({1'b0, twiddle_q.im[SplitBit-1:0]});
    assign twiddle_re_hi = twiddle_q.re[SampleWidth-1:SplitBit];
    assign twiddle_im_hi = twiddle_q.im[SampleWidth-1:SplitBit];

    // partial products
    always_ff @(posedge clk_i) begin
      rr_lo_q <= butterfly_out_q.re * twiddle_re_lo;
      rr_hi_q <= butterfly_out_q.re * twiddle_re_hi;
      ii_lo_q <= butterfly_out_q.im * twiddle_im_lo;
      ii_hi_q <= butterfly_out_q.im * twiddle_im_hi;
      ri_lo_q <= butterfly_out_q.re * twiddle_im_lo;
      ri_hi_q <= butterfly_out_q.re * twiddle_im_hi;
      ir_lo_q <= butterfly_out_q.im * twiddle_re_lo;
      ir_hi_q <= butterfly_out_q.im * twiddle_re_hi;
    end

    // complex sum with the rounding constant
    assign round_const = (scale_q[WordRe] && Sigma != 0) ?
        AccWidth'(2 ** (TwiddleShift + Sigma - 1)) : AccWidth'(2 ** (TwiddleShift - 1));
    assign acc_re = (AccWidth'(rr_hi_q) <<< SplitBit) + AccWidth'(rr_lo_q) -
        (AccWidth'(ii_hi_q) <<< SplitBit) - AccWidth'(ii_lo_q) + round_const;
    assign acc_im = (AccWidth'(ri_hi_q) <<< SplitBit) + AccWidth'(ri_lo_q) +
        (AccWidth'(ir_hi_q) <<< SplitBit) + AccWidth'(ir_lo_q) + round_const;

    always_ff @(posedge clk_i) begin
      if (scale_q[WordRe] && Sigma != 0) begin
        rounded_re_q <= RoundedWidth'(acc_re >>> (TwiddleShift + Sigma));
      end else begin
        rounded_re_q <= RoundedWidth'(acc_re >>> TwiddleShift);
      end
      if (scale_q[WordIm] && Sigma != 0) begin
        rounded_im_q <= RoundedWidth'(acc_im >>> (TwiddleShift + Sigma));
      end else begin
        rounded_im_q <= RoundedWidth'(acc_im >>> TwiddleShift);
      end
    end
  end

  // saturation to the stage width
  always_ff @(posedge clk_i) begin
    logic sat_re;
    logic sat_im;
    re_o  <= saturate_data(rounded_re_q, sat_re);
    im_o  <= saturate_data(rounded_im_q, sat_im);
    sat_o <= {sat_re, sat_im};
  end

  // assertions
  // verilog_format: off
  twiddle_unit_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    twiddle_i.re >= -(2 ** TwiddleShift) && twiddle_i.re <= 2 ** TwiddleShift &&
    twiddle_i.im >= -(2 ** TwiddleShift) && twiddle_i.im <= 2 ** TwiddleShift)
  else $error("lup_fft_stage: twiddle outside the unit circle");

  if (Trivial) begin : g_trivial_checks
    trivial_twiddle_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (twiddle_i.re == SampleWidth'(2 ** TwiddleShift) && twiddle_i.im == '0) ||
      (twiddle_i.re == '0 && twiddle_i.im == -SampleWidth'(2 ** TwiddleShift)))
    else $error("lup_fft_stage: stage %0d takes only the twiddles 1 and -j", Stage);
  end
  // verilog_format: on

endmodule
