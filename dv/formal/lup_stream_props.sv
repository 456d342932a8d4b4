module lup_stream_props #(
  parameter type data_t = logic
) (
  input logic  clk_i,
  input logic  rst_ni,
  input logic  valid_i,
  input logic  ready_i,
  input data_t data_i
);

  // a request is held until it is taken
`ifdef FORMAL
  logic  stall_q;
  data_t data_q;

  always @(posedge clk_i) begin
    stall_q <= rst_ni && valid_i && !ready_i;
    data_q  <= data_i;
  end

  always_comb begin
    if (rst_ni && stall_q) begin
      assume (valid_i && data_i == data_q);
    end
  end
`else
  // verilog_format: off
  // the bench must keep the assumption of the proof
  held_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i && !ready_i |=> valid_i && $stable(data_i));
  // verilog_format: on
`endif

endmodule
