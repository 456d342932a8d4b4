module lup_pic_mapper
  import lup_pkg::*;
  import lup_pic_tables_pkg::*;
(
  input  logic                                       clk_i,
  input  logic                                       rst_ni,
  input  logic                                       valid_i,
  input  logic    [     QmWidth-1:0]                 bits_i,
  input  logic    [  SymbolBits-1:0][PriorWidth-1:0] prior_i,
  output logic                                       valid_o,
  output cplx16_t                                    mean_o,
  output logic    [SoftVarWidth-1:0]                 var_o
);

  localparam int unsigned Levels = SymbolBits / 2;
  localparam int unsigned SignWidth = 14;
  localparam int unsigned SechWidth = 13;
  localparam int unsigned LevelWidth = 16;
  localparam int unsigned ProdWidth = SignWidth + LevelWidth + 1;
  localparam int unsigned SquareWidth = 2 * LevelWidth;
  localparam int unsigned PowerWidth = SquareWidth - 12;
  localparam int unsigned VarTermWidth = SechWidth + PowerWidth;
  localparam int unsigned AxisVarWidth = VarTermWidth + 2;
  localparam int unsigned VarSumWidth = AxisVarWidth + 1;
  localparam int unsigned MeanWidth = SignWidth + LevelWidth + 1;
  localparam int unsigned VarTotalWidth = VarSumWidth + 1;
  localparam int unsigned One = 4096;

  // N_Q << (3 - modulation) and V_Q << (6 - 2 modulation), so that every
  // modulation rounds at the same bit
  localparam int unsigned MeanShift = 29;
  localparam int unsigned VarShift = 32;
  localparam int unsigned MeanScaleWidth = 19;
  localparam int unsigned VarScaleWidth = 22;
  localparam logic [3:0][MeanScaleWidth-1:0] MeanScale = {
    19'd40211, 19'd80900, 19'd165796, 19'd370728
  };
  localparam logic [3:0][VarScaleWidth-1:0] VarScale = {
    22'd24672, 22'd99864, 22'd419424, 22'd2097152
  };
  localparam int unsigned LevelSplit = 8;
  localparam int unsigned LevelProdWidth = SignWidth + LevelSplit + 1;
  localparam int unsigned ScaledMeanWidth = MeanWidth + MeanScaleWidth + 1;
  localparam int unsigned MeanSplit = 10;
  localparam int unsigned MeanHighWidth = MeanWidth + MeanScaleWidth - MeanSplit + 1;
  localparam int unsigned MeanLowWidth = MeanWidth + MeanSplit + 1;
  localparam int unsigned ScaledVarWidth = VarTotalWidth + VarScaleWidth;
  localparam int unsigned VarSplit = 11;
  localparam int unsigned VarHighWidth = VarTotalWidth + VarScaleWidth - VarSplit;
  localparam int unsigned VarLowWidth = VarTotalWidth + VarSplit;

  typedef logic signed [SignWidth-1:0] sign_t;
  typedef logic [SechWidth-1:0] sech_t;
  typedef logic [LevelWidth-1:0] level_t;

  // one axis of a symbol on its way through the recursion
  typedef struct packed {
    sign_t [Levels-1:0]  t;
    sech_t [Levels-1:0]  s;
    level_t [Levels-1:0] a;
  } axis_t;

  typedef struct packed {
    logic [1:0]  modulation;
    logic [2:0]  top;         // m - 1
    axis_t [1:0] axis;        // 0 is I, 1 is Q
  } work_t;

  // the tables by the byte itself, so that the look-up takes no magnitude or negation
  localparam int unsigned Bytes = 2 ** PriorWidth;

  function automatic logic [Bytes-1:0][SignWidth-1:0] sign_mean_table();
    logic [Bytes-1:0][SignWidth-1:0] entries;
    for (int b = 0; b < Bytes; b++) begin
      entries[b] = b < Bytes / 2 ? SignWidth'(Tanh[b]) : -SignWidth'(Tanh[Bytes-b]);
    end
    return entries;
  endfunction

  function automatic logic [Bytes-1:0][SechWidth-1:0] sign_var_table();
    logic [Bytes-1:0][SechWidth-1:0] entries;
    for (int b = 0; b < Bytes; b++) begin
      entries[b] = b < Bytes / 2 ? Sech[b] : Sech[Bytes-b];
    end
    return entries;
  endfunction

  localparam logic [Bytes-1:0][SignWidth-1:0] SignMean = sign_mean_table();
  localparam logic [Bytes-1:0][SechWidth-1:0] SignVar = sign_var_table();

  // entries look-up
  logic  look_valid_q;
  work_t look_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_valid_q <= 1'b0;
    end else begin
      look_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    look_q.modulation <= 2'(bits_i[QmWidth-1:1] - 1'b1);
    look_q.top        <= 3'(bits_i[QmWidth-1:1] - 1'b1);
    for (int x = 0; x < 2; x++) begin
      for (int k = 0; k < Levels; k++) begin
        look_q.axis[x].t[k] <= SignMean[prior_i[2*k+x]];
        // bits past the symbol's own add no variance
        look_q.axis[x].s[k] <= 32'(k) < 32'(bits_i[QmWidth-1:1]) ? SignVar[prior_i[2*k+x]] : '0;
        look_q.axis[x].a[k] <= level_t'(One);
      end
    end
  end

  // recursion a_k = 2^(m-1-k+12) - rs(t_(k+1) a_(k+1), 12), two stages a level
  logic [Levels-2:0] step_valid_q;
  work_t [Levels-2:0] prod_work_q;
  logic signed [LevelProdWidth-1:0] prod_low_q[Levels-1][2];
  logic signed [LevelProdWidth-1:0] prod_high_q[Levels-1][2];
  work_t [Levels-1:0] level_work;
  logic [Levels-1:0] level_valid;
  work_t [Levels-2:0] level_work_q;
  logic [Levels-2:0] level_valid_q;
  // t_0 and a_0 once more for each copy of the mean, apart from the squares' operands
  sign_t [1:0][1:0] mean_t_q;
  level_t [1:0][1:0] mean_a_q;

  assign level_work[Levels-1]  = look_q;
  assign level_valid[Levels-1] = look_valid_q;

  for (genvar k = 0; k < Levels - 1; k++) begin : g_level
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        step_valid_q[k]  <= 1'b0;
        level_valid_q[k] <= 1'b0;
      end else begin
        step_valid_q[k]  <= level_valid[k+1];
        level_valid_q[k] <= step_valid_q[k];
      end
    end

    always_ff @(posedge clk_i) begin
      prod_work_q[k] <= level_work[k+1];
      for (int x = 0; x < 2; x++) begin
        // a level below the top is below 2^(m-1-k) in the value domain, so a_(k+1) has
        // 15 - k bits and the product takes no more
        prod_low_q[k][x] <= level_work[k+1].axis[x].t[k+1] * $signed(
            {1'b0, level_work[k+1].axis[x].a[k+1][LevelSplit-1:0]}
        );
        prod_high_q[k][x] <= level_work[k+1].axis[x].t[k+1] * $signed(
            {1'b0, level_work[k+1].axis[x].a[k+1][LevelWidth-2-k:LevelSplit]}
        );
      end
    end

    level_t [1:0] level;

    always_comb begin
      for (int x = 0; x < 2; x++) begin
        logic signed [ProdWidth-1:0] rounded;
        rounded = ((ProdWidth'(prod_high_q[k][x]) <<< LevelSplit) +
                   ProdWidth'(prod_low_q[k][x]) + ProdWidth'(2 ** 11)) >>> 12;
        level[x] = prod_work_q[k].axis[x].a[k];
        if (3'(k) < prod_work_q[k].top) begin
          level[x] = level_t'((ProdWidth'(1) << (32'(prod_work_q[k].top) - k + 12)) - rounded);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      level_work_q[k] <= prod_work_q[k];
      for (int x = 0; x < 2; x++) begin
        level_work_q[k].axis[x].a[k] <= level[x];
      end
    end

    if (k == 0) begin : g_mean_operands
      always_ff @(posedge clk_i) begin
        for (int x = 0; x < 2; x++) begin
          for (int c = 0; c < 2; c++) begin
            mean_t_q[x][c] <= prod_work_q[k].axis[x].t[k];
            mean_a_q[x][c] <= level[x];
          end
        end
      end
    end

    assign level_work[k]  = level_work_q[k];
    assign level_valid[k] = level_valid_q[k];
  end

  // mean t_0 a_0 and the squares of the levels
  logic moment_valid_q;
  work_t moment_work_q;
  // a copy of the mean for each part of each axis's product
  logic signed [MeanWidth-1:0] mean_q[2][2];
  logic [1:0][Levels-1:0][SquareWidth-1:0] square_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      moment_valid_q <= 1'b0;
    end else begin
      moment_valid_q <= level_valid[0];
    end
  end

  always_ff @(posedge clk_i) begin
    moment_work_q <= level_work[0];
    for (int x = 0; x < 2; x++) begin
      for (int c = 0; c < 2; c++) begin
        mean_q[x][c] <= mean_t_q[x][c] * $signed({1'b0, mean_a_q[x][c]});
      end
      for (int k = 0; k < Levels; k++) begin
        square_q[x][k] <= level_work[0].axis[x].a[k] * level_work[0].axis[x].a[k];
      end
    end
  end

  // rs(a_k^2, 12), and the mean's normalization product in two parts
  logic power_valid_q;
  logic [1:0] power_modulation_q;
  sech_t [1:0][Levels-1:0] power_sech_q;
  logic [1:0][Levels-1:0][PowerWidth-1:0] power_q;
  logic signed [MeanHighWidth-1:0] mean_high[2][4];
  logic signed [MeanLowWidth-1:0] mean_low[2][4];
  logic signed [MeanHighWidth-1:0] mean_high_q[2][4];
  logic signed [MeanLowWidth-1:0] mean_low_q[2][4];

  // Each part is formed with every constant and registered, and the next stage
  // chooses among them. A register of the chosen constant would feed every
  // partial product, and a choice ahead of the register lets synthesis fold
  // the modulation back into the adder trees.
  always_comb begin
    for (int x = 0; x < 2; x++) begin
      for (int m = 0; m < 4; m++) begin
        mean_high[x][m] = mean_q[x][1] * $signed({1'b0, MeanScale[m][MeanScaleWidth-1:MeanSplit]});
        mean_low[x][m]  = mean_q[x][0] * $signed({1'b0, MeanScale[m][MeanSplit-1:0]});
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_valid_q <= 1'b0;
    end else begin
      power_valid_q <= moment_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    power_modulation_q <= moment_work_q.modulation;
    for (int x = 0; x < 2; x++) begin
      mean_high_q[x] <= mean_high[x];
      mean_low_q[x]  <= mean_low[x];
      for (int k = 0; k < Levels; k++) begin
        power_sech_q[x][k] <= moment_work_q.axis[x].s[k];
        power_q[x][k]      <= PowerWidth'((square_q[x][k] + SquareWidth'(2 ** 11)) >> 12);
      end
    end
  end

  // variance terms s_k rs(a_k^2, 12), and the mean's parts of the modulation
  logic term_valid_q;
  logic [1:0] term_modulation_q;
  logic signed [MeanHighWidth-1:0] term_mean_high_q[2];
  logic signed [MeanLowWidth-1:0] term_mean_low_q[2];
  logic [1:0][Levels-1:0][VarTermWidth-1:0] term_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_valid_q <= 1'b0;
    end else begin
      term_valid_q <= power_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    term_modulation_q <= power_modulation_q;
    for (int x = 0; x < 2; x++) begin
      term_mean_high_q[x] <= mean_high_q[x][power_modulation_q];
      term_mean_low_q[x]  <= mean_low_q[x][power_modulation_q];
      for (int k = 0; k < Levels; k++) begin
        term_q[x][k] <= power_sech_q[x][k] * power_q[x][k];
      end
    end
  end

  // variance of the symbol, and the mean joined and rounded by 25 + m
  logic sum_valid_q;
  cplx16_t sum_mean_q;
  logic [VarTotalWidth-1:0] var_total_q;
  logic signed [ScaledMeanWidth-1:0] mean_rounded[2];

  always_comb begin
    for (int x = 0; x < 2; x++) begin
      mean_rounded[x] = ((ScaledMeanWidth'(term_mean_high_q[x]) <<< MeanSplit) +
          ScaledMeanWidth'(term_mean_low_q[x]) +
          ScaledMeanWidth'(2 ** (MeanShift - 1))) >>> MeanShift;
    end
  end

  logic [1:0] sum_modulation_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= term_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    sum_modulation_q <= term_modulation_q;
    sum_mean_q.re <= mean_rounded[0][SampleWidth-1:0];
    sum_mean_q.im <= mean_rounded[1][SampleWidth-1:0];
    var_total_q      <= VarTotalWidth'(term_q[0][0]) + VarTotalWidth'(term_q[0][1]) +
        VarTotalWidth'(term_q[0][2]) + VarTotalWidth'(term_q[0][3]) +
        VarTotalWidth'(term_q[1][0]) + VarTotalWidth'(term_q[1][1]) +
        VarTotalWidth'(term_q[1][2]) + VarTotalWidth'(term_q[1][3]);
  end

  // variance's normalization product in two parts, chosen as for the mean
  logic scale_valid_q;
  cplx16_t scale_mean_q;
  logic [VarHighWidth-1:0] var_high[4];
  logic [VarLowWidth-1:0] var_low[4];
  logic [1:0] scale_modulation_q;
  logic [VarHighWidth-1:0] var_high_q[4];
  logic [VarLowWidth-1:0] var_low_q[4];

  always_comb begin
    for (int m = 0; m < 4; m++) begin
      var_high[m] = var_total_q * VarScale[m][VarScaleWidth-1:VarSplit];
      var_low[m]  = var_total_q * VarScale[m][VarSplit-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_valid_q <= 1'b0;
    end else begin
      scale_valid_q <= sum_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    scale_mean_q <= sum_mean_q;
    scale_modulation_q <= sum_modulation_q;
    var_high_q <= var_high;
    var_low_q <= var_low;
  end

  // variance joined and rounded by 24 + 2m
  logic join_valid_q;
  cplx16_t join_mean_q;
  logic [SoftVarWidth-1:0] join_var_q;
  logic [ScaledVarWidth-1:0] var_rounded;

  assign var_rounded = ((ScaledVarWidth'(var_high_q[scale_modulation_q]) << VarSplit) +
      ScaledVarWidth'(var_low_q[scale_modulation_q]) +
      (ScaledVarWidth'(1) << (VarShift - 1))) >> VarShift;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      join_valid_q <= 1'b0;
    end else begin
      join_valid_q <= scale_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    join_mean_q <= scale_mean_q;
    join_var_q  <= var_rounded[SoftVarWidth-1:0];
  end

  // output register
  logic out_valid_q;
  cplx16_t mean_out_q;
  logic [SoftVarWidth-1:0] var_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= join_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    mean_out_q <= join_mean_q;
    var_out_q  <= join_var_q;
  end

  logic unused_top;
  assign unused_top = ^moment_work_q.top;

  assign valid_o = out_valid_q;
  assign mean_o  = mean_out_q;
  assign var_o   = var_out_q;

  // assertions
  // verilog_format: off
  bits_known_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i |-> bits_i inside {4'd2, 4'd4, 4'd6, 4'd8})
  else $error("lup_pic_mapper: %0d bits per symbol", bits_i);

  mean_fits_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    term_valid_q |-> mean_rounded[0] >= -(2 ** (SampleWidth - 1)) &&
        mean_rounded[0] < 2 ** (SampleWidth - 1) && mean_rounded[1] >= -(2 ** (SampleWidth - 1)) &&
        mean_rounded[1] < 2 ** (SampleWidth - 1))
  else $error("lup_pic_mapper: soft symbol mean beyond 16 bits");

  var_fits_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    scale_valid_q |-> var_rounded < 2 ** SoftVarWidth)
  else $error("lup_pic_mapper: soft symbol variance beyond 16 bits");
  // verilog_format: on

endmodule
