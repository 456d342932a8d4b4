module lup_job_engine_wdog #(
  parameter int unsigned Width = 32
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             armed_i,
  input  logic             activity_i,
  input  logic [Width-1:0] limit_i,
  output logic             expire_o
);

  localparam int unsigned LowWidth = Width / 2;
  localparam int unsigned HighWidth = Width - LowWidth;

  // A down-counter in two halves with the borrow passed on one cycle later, so
  // that no carry chain spans the whole count.
  logic [ LowWidth-1:0] low_q;
  logic [HighWidth-1:0] high_q;
  logic                 borrow_q;
  logic                 enabled_q;
  logic                 expire_q;
  logic                 restart;
  logic                 zero;
  logic                 disable_now;

  // A new nonzero limit is taken at the next restart, and a limit of 0 stops
  // the count from expiring at once, so the count may run on while disabled.
  assign disable_now = (limit_i == '0);
  assign restart = !armed_i || activity_i || expire_q;
  assign zero = (low_q == '0) && (high_q == '0) && !borrow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q <= '0;
      high_q <= '0;
      borrow_q <= 1'b0;
      enabled_q <= 1'b0;
      expire_q <= 1'b0;
    end else begin
      expire_q <= enabled_q && !disable_now && !restart && zero;
      if (disable_now) begin
        enabled_q <= 1'b0;
      end else if (restart) begin
        enabled_q <= 1'b1;
      end

      if (restart) begin
        low_q <= limit_i[LowWidth-1:0];
        high_q <= limit_i[Width-1:LowWidth];
        borrow_q <= 1'b0;
      end else if (!zero) begin
        low_q <= low_q - 1'b1;
        borrow_q <= (low_q == '0);
        if (borrow_q) begin
          high_q <= high_q - 1'b1;
        end
      end
    end
  end

  assign expire_o = expire_q;

  // assertions
  // verilog_format: off
  watchdog_fires_once_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    expire_q |=> !expire_q);
  watchdog_zero_limit_quiet_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    disable_now |=> !expire_q);
  // verilog_format: on

endmodule
