module lup_job_engine_ring_addr
  import lup_pkg::*;
#(
  parameter int unsigned EntryBytes = 128
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  addr_t                    base_i,
  input  logic  [RingIdxWidth-1:0] index_i,
  output addr_t                    addr_o,
  output logic                     settled_o
);

  localparam int unsigned Align = $clog2(EntryBytes);
  localparam int unsigned Split = Align + RingIdxWidth;
  localparam int unsigned IncSplit = 30;

  // An entry address adds the index to the low base bits, and takes the high
  // base bits or their increment, which takes two cycles.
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

  // The increment is valid once the high base bits have held for two edges.
  // Users of the address wait for settled_o, so a base write may arrive here
  // as late as the write that enables the ring.
  logic [AddrWidth-1:Split] high_q;
  logic                     moved;
  logic [              1:0] age_q;

  assign moved = (base_i[AddrWidth-1:Split] != high_q);

  always_ff @(posedge clk_i) begin
    high_q <= base_i[AddrWidth-1:Split];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= 2'd2;
    end else if (moved) begin
      age_q <= 2'd1;
    end else if (age_q != '0) begin
      age_q <= age_q - 1'b1;
    end
  end

  assign settled_o = !moved && (age_q == '0);

  if (EntryBytes != (1 << Align) || Split >= IncSplit) begin : g_bad_entry
    $error("ring entry size must be a power of two well below 1 GB");
  end

  // assertions
  // verilog_format: off
  base_aligned_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    base_i[Align-1:0] == '0);

  addr_of_index_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    settled_o |-> addr_o == base_i + (addr_t'(index_i) << Align));

  settled_after_two_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $stable(base_i) && $past($stable(base_i)) && $past(rst_ni) && $past(rst_ni, 2) |->
        settled_o);
  // verilog_format: on

endmodule
