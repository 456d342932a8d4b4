module lup_rst_sync (
  input  logic clk_i,
  input  logic rst_ni,
  output logic rst_no
);

  localparam int unsigned Stages = 2;

  logic [Stages-1:0] sync_q;

  // asynchronous assert, synchronous release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[Stages-1];

  // assertions
  // verilog_format: off
  reset_follows_input_a : assert property (@(posedge clk_i)
    !rst_ni |-> !rst_no);

  release_delayed_a : assert property (@(posedge clk_i)
    $rose(rst_no) |-> $past(rst_ni, Stages));
  // verilog_format: on

endmodule
