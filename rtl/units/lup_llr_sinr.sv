module lup_llr_sinr
  import lup_pkg::*;
  import lup_bpu_tables_pkg::Recip;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   valid_i,
  input  logic [   NpiWidth-1:0] npi_i,
  input  logic [SinrMuWidth-1:0] mu_i,
  output logic                   valid_o,
  output logic [  SinrWidth-1:0] sinr_o
);

  localparam int unsigned ShiftWidth = $clog2(NpiWidth);
  localparam int unsigned NormWidth = 16;
  localparam int unsigned SeedWidth = 16;
  localparam int unsigned IndexShift = 7;
  localparam int unsigned IndexWidth = 8;
  localparam int unsigned ResidualWidth = 33;
  localparam int unsigned RefineWidth = SeedWidth + ResidualWidth;
  localparam int unsigned RecipWidth = 24;
  localparam int unsigned ScaleWidth = SinrMuWidth + RecipWidth;
  localparam int unsigned LeftShift = 5;
  localparam int unsigned WideWidth = ScaleWidth + LeftShift;
  localparam logic [SinrWidth-1:0] SinrMax = '1;

  // The zero-NPI rule keeps its own flag down the pipeline, because the
  // reciprocal of zero is not formed.
  typedef struct packed {
    logic                   zero;
    logic [ShiftWidth-1:0]  shift;
    logic [SinrMuWidth-1:0] mu;
  } side_t;

  localparam int unsigned Stages = 11;

  logic  [Stages-1:0] valid_q;
  side_t [Stages-1:0] side_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  // position of the leading one
  logic [  NpiWidth-1:0] npi_s1;
  logic [ShiftWidth-1:0] lead;

  always_comb begin
    lead = '0;
    for (int i = 0; i < NpiWidth; i++) begin
      if (npi_i[i]) lead = ShiftWidth'(i);
    end
  end

  always_ff @(posedge clk_i) begin
    npi_s1    <= npi_i;
    side_q[0] <= '{zero: npi_i == '0, shift: lead, mu: mu_i};
  end

  // normalized to bit 15, truncated from above
  logic [NormWidth-1:0] norm_s2;

  always_ff @(posedge clk_i) begin
    side_q[1] <= side_q[0];
    if (side_q[0].shift >= ShiftWidth'(NormWidth - 1)) begin
      norm_s2 <= NormWidth'(npi_s1 >> (side_q[0].shift - ShiftWidth'(NormWidth - 1)));
    end else begin
      norm_s2 <= NormWidth'(npi_s1 << (ShiftWidth'(NormWidth - 1) - side_q[0].shift));
    end
  end

  // table seed
  logic [NormWidth-1:0] norm_s3;
  logic [SeedWidth-1:0] seed_s3;

  always_ff @(posedge clk_i) begin
    side_q[2] <= side_q[1];
    norm_s3   <= norm_s2;
    seed_s3   <= Recip[norm_s2[IndexShift+:IndexWidth]];
  end

  // Newton step d = 2^32 - n T0, then T = rs(T0 d, 24)
  logic [2*SeedWidth-1:0] check_s4;
  logic [  SeedWidth-1:0] seed_s4;
  logic [2*SeedWidth-1:0] residual_s5;
  logic [  SeedWidth-1:0] seed_s5;
  logic [RefineWidth-1:0] refine_s6;
  logic [ RecipWidth-1:0] recip_s7;
  // 2^32 - n T0 is kept as ~(n T0), and the product adds T0 back, because
  // synthesis builds the subtraction as a carry chain that misses the clock
  always_ff @(posedge clk_i) begin
    side_q[3]   <= side_q[2];
    check_s4    <= norm_s3 * seed_s3;
    seed_s4     <= seed_s3;
    side_q[4]   <= side_q[3];
    residual_s5 <= ~check_s4;
    seed_s5     <= seed_s4;
    side_q[5]   <= side_q[4];
    refine_s6   <= seed_s5 * residual_s5 + RefineWidth'(seed_s5);
    side_q[6]   <= side_q[5];
    recip_s7    <= RecipWidth'((refine_s6 + RefineWidth'(2 ** 23)) >> 24);
  end

  // a = rs(mu T, 16), then mu a
  logic [ScaleWidth-1:0] scale_s8;
  logic [RecipWidth-1:0] half_s9;
  logic [ScaleWidth-1:0] sinr_s10;
  logic right_s10;
  logic [ShiftWidth-1:0] down_shift_s10;
  logic [ShiftWidth-1:0] up_shift_s10;

  always_ff @(posedge clk_i) begin
    side_q[7] <= side_q[6];
    scale_s8  <= side_q[6].mu * recip_s7;
    side_q[8] <= side_q[7];
    half_s9   <= RecipWidth'((scale_s8 + ScaleWidth'(2 ** 15)) >> 16);
    side_q[9] <= side_q[8];
    sinr_s10  <= side_q[8].mu * half_s9;
  end

  // shift amounts of the last stage, registered apart to cut their fan-out
  always_ff @(posedge clk_i) begin
    right_s10      <= side_q[8].shift > ShiftWidth'(LeftShift);
    down_shift_s10 <= side_q[8].shift - ShiftWidth'(LeftShift + 1);
    up_shift_s10   <= ShiftWidth'(LeftShift) - side_q[8].shift;
  end

  // rs by pn - 5, which shifts left for a leading one below bit 5, and the
  // clamp. The right shift stops one bit short, and the rounding increment
  // follows the last register, because neither a rounding add ahead of the
  // shift nor an increment after it fits the stage.
  logic [WideWidth-1:0] down;
  logic [WideWidth-1:0] up;
  logic down_max;
  logic up_max;
  logic max_s11;
  logic round_s11;
  logic [SinrWidth-1:0] value_s11;
  logic [SinrWidth-1:0] sinr_rounded;

  always_comb begin
    down = WideWidth'(sinr_s10) >> down_shift_s10;
    up = WideWidth'(sinr_s10) << up_shift_s10;
    down_max = down[WideWidth-1:SinrWidth+1] != '0 || down[SinrWidth:0] == '1;
    up_max = up[WideWidth-1:SinrWidth] != '0;
  end

  always_ff @(posedge clk_i) begin
    side_q[10] <= side_q[9];
    max_s11    <= side_q[9].zero || (right_s10 ? down_max : up_max);
    round_s11  <= right_s10 && down[0];
    value_s11  <= right_s10 ? down[SinrWidth:1] : up[SinrWidth-1:0];
  end

  assign sinr_rounded = max_s11 ? SinrMax : value_s11 + SinrWidth'(round_s11);

  assign valid_o = valid_q[Stages-1];
  assign sinr_o = sinr_rounded;

  logic unused_side;
  assign unused_side = ^side_q[10];

  // assertions
  // verilog_format: off
  mu_not_zero_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i |-> mu_i != '0)
  else $error("lup_llr_sinr: mu of zero");

  seed_normalized_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q[1] && !side_q[1].zero |-> norm_s2[NormWidth-1])
  else $error("lup_llr_sinr: NPI not normalized to bit %0d", NormWidth - 1);
  // verilog_format: on

endmodule
