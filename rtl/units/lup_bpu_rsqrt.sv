module lup_bpu_rsqrt
  import lup_bpu_tables_pkg::*;
#(
  parameter int unsigned PivotWidth = 24,
  parameter int unsigned RootWidth  = 25
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  in_valid_i,
  input  logic [PivotWidth-2:0] pivot_i,
  output logic                  out_valid_o,
  output logic [ RootWidth-1:0] root_o
);

  localparam int unsigned Steps = 2;
  localparam int unsigned StagesPerStep = 6;
  localparam int unsigned Latency = 3 + Steps * StagesPerStep;

  localparam int unsigned MantWidth = 24;
  localparam int unsigned ScaleWidth = 4;
  localparam int unsigned YWidth = 17;
  localparam int unsigned SquareWidth = 2 * YWidth;
  localparam int unsigned AWidth = 18;
  localparam int unsigned ASlices = 3;
  localparam int unsigned ASliceWidth = AWidth / ASlices;
  localparam int unsigned CWidth = 19;
  localparam int unsigned ProdWidth = MantWidth + ASliceWidth;
  localparam int unsigned CSumWidth = MantWidth + AWidth + 2;
  localparam int unsigned YcWidth = YWidth + CWidth;
  localparam int unsigned SeedShift = 18;
  localparam int unsigned PivotMsbMax = PivotWidth - 2;
  localparam int unsigned PivotPoint = 20;
  localparam int unsigned SquareShift = 16;
  localparam int unsigned ProductShift = 22;
  localparam int unsigned StepShift = 17;

  // c = 3 * 2^16 - rs(m * a, 22), folded into one sum
  localparam logic [CSumWidth-1:0] CFold = CSumWidth'((64'd3 << 38) + (64'd1 << 21) - 64'd1);

  logic [Latency-1:0] valid_q;

  // leading one, then normalize
  logic [$clog2(PivotWidth)-1:0] msb;
  logic [$clog2(PivotWidth)-1:0] msb_q;
  logic [PivotWidth-2:0] pivot_q;
  logic signed [ScaleWidth-1:0] scale;
  logic [ScaleWidth:0] norm_shift;
  logic [MantWidth-1:0] mant_q;
  logic signed [ScaleWidth-1:0] scale_q[Latency-1];

  always_comb begin
    msb = '0;
    for (int b = 0; b <= PivotMsbMax; b++) begin
      if (pivot_i[b]) begin
        msb = ($clog2(PivotWidth))'(b);
      end
    end
    // floor((p - 20) / 2) as an arithmetic shift
    scale = ScaleWidth'((int'(msb_q) - PivotPoint) >>> 1);
    norm_shift = (ScaleWidth + 1)'(2 - 2 * int'(scale));
  end

  always_ff @(posedge clk_i) begin
    msb_q <= msb;
    pivot_q <= pivot_i;
    mant_q <= MantWidth'({1'b0, pivot_q} << norm_shift);
    scale_q[0] <= scale;
    for (int s = 1; s < Latency - 1; s++) begin
      scale_q[s] <= scale_q[s-1];
    end
  end

  // seed
  logic [YWidth-1:0] seed_q;
  logic [MantWidth-1:0] mant_seed_q;

  always_ff @(posedge clk_i) begin
    seed_q <= RsqrtSeed[mant_q[MantWidth-1:SeedShift]];
    mant_seed_q <= mant_q;
  end

  // two Newton steps, six stages each
  logic [Steps:0][YWidth-1:0] y_step;
  logic [Steps-1:0][MantWidth-1:0] m_step;

  assign y_step[0] = seed_q;
  assign m_step[0] = mant_seed_q;

  for (genvar n = 0; n < Steps; n++) begin : g_step
    logic [SquareWidth-1:0] square_q;
    logic [AWidth-1:0] a_q;
    logic [ASlices-1:0][ProdWidth-1:0] prod_q;
    logic signed [CWidth-1:0] c_q;
    logic signed [YcWidth-1:0] yc_q;
    logic [YWidth-1:0] y_q;
    logic [3:0][YWidth-1:0] y_hold_q;
    logic [4:0][MantWidth-1:0] m_hold_q;
    logic [CSumWidth-1:0] c_sum;
    logic [YcWidth-1:0] y_round;

    assign c_sum = CFold - CSumWidth'(prod_q[0]) - (CSumWidth'(prod_q[1]) << ASliceWidth) -
        (CSumWidth'(prod_q[2]) << (2 * ASliceWidth));
    assign y_round = YcWidth'(yc_q) + (YcWidth'(1) << (StepShift - 1));

    always_ff @(posedge clk_i) begin
      // a = rs(y * y, 16)
      square_q <= SquareWidth'(y_step[n]) * SquareWidth'(y_step[n]);
      y_hold_q[0] <= y_step[n];
      m_hold_q[0] <= m_step[n];
      a_q <= AWidth'((square_q + (SquareWidth'(1) << (SquareShift - 1))) >> SquareShift);
      y_hold_q[1] <= y_hold_q[0];
      m_hold_q[1] <= m_hold_q[0];

      // m * a over two stages, then c
      for (int k = 0; k < ASlices; k++) begin
        prod_q[k] <= ProdWidth'(m_hold_q[1]) * ProdWidth'(a_q[k*ASliceWidth+:ASliceWidth]);
      end
      y_hold_q[2] <= y_hold_q[1];
      m_hold_q[2] <= m_hold_q[1];
      c_q <= CWidth'(signed'(c_sum) >>> ProductShift);
      y_hold_q[3] <= y_hold_q[2];
      m_hold_q[3] <= m_hold_q[2];

      // y = rs(y * c, 17)
      yc_q <= signed'({1'b0, y_hold_q[3]}) * c_q;
      m_hold_q[4] <= m_hold_q[3];
      y_q <= YWidth'(y_round >> StepShift);
    end

    assign y_step[n+1] = y_q;
    if (n + 1 < Steps) begin : g_next
      logic [MantWidth-1:0] m_next_q;

      always_ff @(posedge clk_i) begin
        m_next_q <= m_hold_q[4];
      end

      assign m_step[n+1] = m_next_q;
    end else begin : g_last
      logic unused_mant;
      assign unused_mant = ^m_hold_q[4];
    end
  end

  // r = y * 2^(1 - s)
  logic [ScaleWidth:0] out_shift;
  assign out_shift = (ScaleWidth + 1)'(1 - int'(scale_q[Latency-2]));
  assign root_o = RootWidth'(y_step[Steps]) << out_shift;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], in_valid_i};
    end
  end

  assign out_valid_o = valid_q[Latency-1];

  // assertions
  pivot_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> pivot_i >= (PivotWidth - 1)'(lup_bpu_pkg::PivotFloor));

  root_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> !$isunknown(root_o));

endmodule
