module lup_job_engine_prior
  import lup_pkg::*;
(
  input  logic                                   clk_i,
  input  logic                                   rst_ni,
  input  logic                                   start_i,
  input  logic [ RdDataWidth-1:0]                header_i,
  input  logic [UserCntWidth-1:0]                users_i,
  input  logic [  NoiseWidth-1:0]                noise_i,
  output logic                                   busy_o,
  output logic                                   done_o,
  output logic                                   error_o,
  output logic [       Users-1:0][LoadWidth-1:0] loading_o
);

  localparam int unsigned PrecisionWidth = 16;
  localparam int unsigned PrecisionFraction = 8;
  localparam int unsigned ProductWidth = NoiseWidth + PrecisionWidth;
  localparam int unsigned SplitBits = 24;
  localparam int unsigned HeaderUsed = Users * PrecisionWidth;
  localparam int unsigned IndexWidth = UserCntWidth;
  localparam logic [ProductWidth-1:0] Half = ProductWidth'(1) << (PrecisionFraction - 1);

  typedef logic [PrecisionWidth-1:0] precision_t;

  // header check
  precision_t [Users-1:0] precision;
  logic                   fail;

  assign precision = header_i[HeaderUsed-1:0];

  always_comb begin
    fail = (header_i[RdDataWidth-1:HeaderUsed] != '0);
    for (int u = 0; u < Users; u++) begin
      if (UserCntWidth'(u) < users_i) begin
        fail |= (precision[u][PrecisionWidth-1:PrecisionFraction] == '0);
      end else begin
        fail |= (precision[u] != '0);
      end
    end
  end

  // One multiplier serves the columns in turn, because the loadings are made once
  // a job. The precisions shift down to it, and each column then takes the
  // product, the rounding add of its low half and the carry into its high half,
  // one stage each.
  logic                  sweep_q;
  logic [IndexWidth-1:0] column_q;
  logic                  product_valid_q;
  logic [IndexWidth-1:0] product_column_q;
  logic                  round_valid_q;
  logic [IndexWidth-1:0] round_column_q;
  logic                  done_q;
  logic                  last_column;

  assign last_column = (column_q == IndexWidth'(Users - 1));

  precision_t [Users-1:0] precision_q;
  logic                   fail_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      precision_q <= precision;
      fail_q <= fail;
    end else if (sweep_q) begin
      precision_q <= precision_q >> PrecisionWidth;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q <= 1'b0;
      column_q <= '0;
      product_valid_q <= 1'b0;
      product_column_q <= '0;
      round_valid_q <= 1'b0;
      round_column_q <= '0;
      done_q <= 1'b0;
    end else begin
      if (start_i) begin
        sweep_q  <= 1'b1;
        column_q <= '0;
      end else if (sweep_q) begin
        sweep_q  <= !last_column;
        column_q <= column_q + 1'b1;
      end
      product_valid_q <= sweep_q;
      product_column_q <= column_q;
      round_valid_q <= product_valid_q;
      round_column_q <= product_column_q;
      done_q <= round_valid_q && (round_column_q == IndexWidth'(Users - 1));
    end
  end

  // stage 1: product
  logic [ProductWidth-1:0] product_q;

  always_ff @(posedge clk_i) begin
    product_q <= ProductWidth'(noise_i) * ProductWidth'(precision_q[0]);
  end

  // stage 2: round half up, low half
  logic [               SplitBits:0] round_lo_q;
  logic [ProductWidth-SplitBits-1:0] round_hi_q;

  always_ff @(posedge clk_i) begin
    round_lo_q <= (SplitBits + 1)'(product_q[SplitBits-1:0]) + (SplitBits + 1)'(Half);
    round_hi_q <= product_q[ProductWidth-1:SplitBits];
  end

  // stage 3: high half, or N0 for the columns past the users
  logic [Users-1:0][LoadWidth-1:0] loading_q;

  always_ff @(posedge clk_i) begin
    if (round_valid_q) begin
      if (round_column_q < users_i) begin
        loading_q[round_column_q[IndexWidth-2:0]] <= {
          round_hi_q + (ProductWidth - SplitBits)'(round_lo_q[SplitBits]),
          round_lo_q[SplitBits-1:PrecisionFraction]
        };
      end else begin
        loading_q[round_column_q[IndexWidth-2:0]] <= LoadWidth'(noise_i);
      end
    end
  end

  assign busy_o = sweep_q || product_valid_q || round_valid_q;
  assign done_o = done_q;
  assign error_o = fail_q;
  assign loading_o = loading_q;

  // the rounded product fills the loading exactly
  if (ProductWidth - PrecisionFraction != LoadWidth) begin : g_bad_width
    $error("rounded product of N0 and a precision does not fill a loading");
  end

  // assertions
  // verilog_format: off
  start_when_idle_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> !busy_o);

  done_after_sweep_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_o |-> !busy_o && $past(round_valid_q));

  no_round_overflow_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    round_valid_q |-> round_hi_q != '1 || !round_lo_q[SplitBits]);
  // verilog_format: on

endmodule
