module lup_fft_lane
  import lup_pkg::*;
#(
  parameter int unsigned Stages = 6,
  parameter int unsigned DataWidth = 20,
  parameter int unsigned GuardBits = 2
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  cplx16_t                   sample_i,
  input  logic    [Stages-1:0]      butterfly_i,
  input  cplx16_t [Stages-1:0]      twiddle_i,
  input  logic    [Stages-1:0]      scale_i,
  output cplx16_t                   sample_o,
  output logic    [  Stages:0][1:0] sat_o
);

  localparam logic signed [SampleWidth-1:0] SampleMax = (2 ** (SampleWidth - 1)) - 1;
  localparam logic signed [SampleWidth-1:0] SampleMin = -(2 ** (SampleWidth - 1));

  logic signed [Stages:0][DataWidth-1:0] re;
  logic signed [Stages:0][DataWidth-1:0] im;

  // guard bits below the input's LSB
  assign re[0] = DataWidth'(sample_i.re) <<< GuardBits;
  assign im[0] = DataWidth'(sample_i.im) <<< GuardBits;

  // radix-2 stages
  for (genvar s = 1; s <= Stages; s++) begin : g_stage
    lup_fft_stage #(
      .Stages   (Stages),
      .Stage    (s),
      .DataWidth(DataWidth)
    ) u_stage (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .re_i       (re[s-1]),
      .im_i       (im[s-1]),
      .butterfly_i(butterfly_i[s-1]),
      .twiddle_i  (twiddle_i[s-1]),
      .scale_i    (scale_i[s-1]),
      .re_o       (re[s]),
      .im_o       (im[s]),
      .sat_o      (sat_o[s-1])
    );
  end

  // output rounding and saturation
  function automatic logic signed [SampleWidth-1:0] saturate_output(
      logic signed [DataWidth-1:0] value, output logic saturated);
    logic signed [DataWidth:0] rounded;
    rounded   = ((DataWidth + 1)'(value) + (DataWidth + 1)'(2 ** (GuardBits - 1))) >>> GuardBits;
    saturated = 1'b1;
    if (rounded > (DataWidth + 1)'(SampleMax)) begin
      return SampleMax;
    end
    if (rounded < (DataWidth + 1)'(SampleMin)) begin
      return SampleMin;
    end
    saturated = 1'b0;
    return rounded[SampleWidth-1:0];
  endfunction

  logic [1:0] sat_out_q;

  always_ff @(posedge clk_i) begin
    logic sat_re;
    logic sat_im;
    sample_o.re <= saturate_output(re[Stages], sat_re);
    sample_o.im <= saturate_output(im[Stages], sat_im);
    sat_out_q   <= {sat_re, sat_im};
  end

  assign sat_o[Stages] = sat_out_q;

  // parameter checks
  if (DataWidth < SampleWidth + GuardBits + 2 || GuardBits == 0) begin : g_bad_width
    $error("lup_fft_lane: DataWidth %0d leaves no headroom above the samples", DataWidth);
  end

  // assertions
`ifndef SYNTHESIS
  // verilog_format: off
  saturated_re_at_rail_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    sat_out_q[1] |-> sample_o.re == SampleMax || sample_o.re == SampleMin)
  else $error("lup_fft_lane: real part flagged as saturated inside the range");

  saturated_im_at_rail_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    sat_out_q[0] |-> sample_o.im == SampleMax || sample_o.im == SampleMin)
  else $error("lup_fft_lane: imaginary part flagged as saturated inside the range");
  // verilog_format: on
`endif

endmodule
