module lup_delay #(
  parameter int unsigned Depth  = 1,
  parameter type         data_t = logic
) (
  input  logic  clk_i,
  input  logic  rst_ni,
  input  logic  valid_i,
  input  data_t data_i,
  output logic  valid_o,
  output data_t data_o
);

  if (Depth == 0) begin : g_direct
    assign valid_o = valid_i;
    assign data_o  = data_i;
  end else begin : g_delay
    logic  [Depth-1:0] valid_q;
    data_t [Depth-1:0] data_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= '0;
      end else begin
        valid_q[0] <= valid_i;
        for (int unsigned i = 1; i < Depth; i++) begin
          valid_q[i] <= valid_q[i-1];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      data_q[0] <= data_i;
      for (int unsigned i = 1; i < Depth; i++) begin
        data_q[i] <= data_q[i-1];
      end
    end

    assign valid_o = valid_q[Depth-1];
    assign data_o  = data_q[Depth-1];
  end

  // assertions
`ifndef SYNTHESIS
  if (Depth > 0) begin : g_assert
    // verilog_format: off
    valid_delayed_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> ##Depth valid_o)
    else $error("lup_delay: valid lost on its way through %0d stages", Depth);

    no_valid_added_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !valid_i |-> ##Depth !valid_o)
    else $error("lup_delay: valid out of nothing after %0d stages", Depth);
    // verilog_format: on
  end
`endif

endmodule
