module lup_job_engine_ring_addr
  import lup_pkg::*;
#(
  parameter int unsigned EntryBytes = 128
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  addr_t                    base_i,
  input  logic  [RingIdxWidth-1:0] index_i,
  output addr_t                    addr_o
);

  localparam int unsigned Align = $clog2(EntryBytes);
  localparam int unsigned Split = Align + RingIdxWidth;
  localparam int unsigned IncSplit = 30;

  // An entry address adds the index to the low base bits, and takes the high
  // base bits or their increment. The increment takes two cycles, and the
  // enable write that must follow a base write takes exactly as long, so an
  // extra register stage on the APB side would need a fetch hold-off here.
  logic [AddrWidth-1:Split] high_inc_q;
  logic [   IncSplit:Split] mid_inc_q;
  logic [   RingIdxWidth:0] low;

  always_ff @(posedge clk_i) begin
    mid_inc_q <= (IncSplit - Split + 1)'(base_i[IncSplit-1:Split]) + 1'b1;
    high_inc_q <= {
      base_i[AddrWidth-1:IncSplit] + (AddrWidth - IncSplit)'(mid_inc_q[IncSplit]),
      mid_inc_q[IncSplit-1:Split]
    };
  end

  always_comb begin
    low = (RingIdxWidth + 1)'(base_i[Split-1:Align]) + (RingIdxWidth + 1)'(index_i);
    addr_o = {
      low[RingIdxWidth] ? high_inc_q : base_i[AddrWidth-1:Split], low[RingIdxWidth-1:0], Align'(0)
    };
  end

  if (EntryBytes != (1 << Align) || Split >= IncSplit) begin : g_bad_entry
    $error("ring entry size must be a power of two well below 1 GB");
  end

  // assertions
  // verilog_format: off
  base_aligned_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    base_i[Align-1:0] == '0);

  addr_of_index_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $stable(base_i) && $past($stable(base_i)) |->
        addr_o == base_i + (addr_t'(index_i) << Align));
  // verilog_format: on

endmodule
