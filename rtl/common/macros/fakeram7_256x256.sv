module fakeram7_256x256 (
  input  logic         clk,
  input  logic         ce_in,
  input  logic         we_in,
  input  logic [  7:0] addr_in,
  input  logic [255:0] wd_in,
  output logic [255:0] rd_out
);

  localparam int unsigned Rows = 256;

  logic [255:0] mem[Rows];

  // The Liberty gives rd_out one arc, from the rising edge of clk, and none
  // from wd_in, so rd_out is a register loaded at the edge. A write cycle
  // loads it with the word's old contents (read-old), and it holds while
  // ce_in is low.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_out <= mem[addr_in];
    end
  end

  // assertions
  // verilog_format: off
  request_known_a : assert property (@(posedge clk)
    ce_in |-> !$isunknown({we_in, addr_in}));
  // verilog_format: on

endmodule
