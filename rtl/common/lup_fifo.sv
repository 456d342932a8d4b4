module lup_fifo #(
  parameter int unsigned Depth = 2,
  parameter type data_t = logic,
  parameter bit WriteFree = 1'b0
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic                        flush_i,
  input  logic                        in_valid_i,
  output logic                        in_ready_o,
  input  data_t                       in_data_i,
  output logic                        out_valid_o,
  input  logic                        out_ready_i,
  output data_t                       out_data_o,
  output logic  [$clog2(Depth+1)-1:0] count_o
);

  localparam int unsigned PtrWidth = $clog2(Depth);
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  if (Depth < 2) begin : g_bad_depth
    $error("lup_fifo: Depth must be at least 2 for full throughput, got %0d", Depth);
  end

  data_t mem_q[Depth];
  logic [PtrWidth-1:0] wr_ptr_q;
  logic [PtrWidth-1:0] rd_ptr_q;
  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] count_d;
  logic ready_q;
  logic push;
  logic pop;
  logic write;

  // ready comes from a flop that resets low, so nothing is taken in reset
  assign in_ready_o = ready_q;
  assign out_valid_o = count_q != '0;
  assign out_data_o = mem_q[rd_ptr_q];
  assign count_o = count_q;

  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  always_comb begin
    count_d = count_q;
    if (flush_i) begin
      count_d = '0;
    end else if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end
  end

  // pointers and count, dropping a transfer in a flush cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      ready_q  <= 1'b0;
    end else begin
      count_q <= count_d;
      ready_q <= count_d != FullCount;
      if (flush_i) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
      end else begin
        if (push) begin
          wr_ptr_q <= wr_ptr_q == LastPtr ? '0 : wr_ptr_q + 1'b1;
        end
        if (pop) begin
          rd_ptr_q <= rd_ptr_q == LastPtr ? '0 : rd_ptr_q + 1'b1;
        end
      end
    end
  end

  // WriteFree writes the free entry in every cycle with room, which keeps the input valid off the
  // storage enables. The entry holds nothing until a push moves the write pointer past it.
  assign write = WriteFree ? in_ready_o : push;

  // storage
  always_ff @(posedge clk_i) begin
    if (write && !flush_i) begin
      mem_q[wr_ptr_q] <= in_data_i;
    end
  end

  // assertions
  // verilog_format: off
  in_held_a : assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_data_i));

  out_held_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i && !flush_i |=> out_valid_o && $stable(out_data_o));

  count_bounded_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_q <= FullCount);

  count_grows_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    push && !pop && !flush_i |=> count_q == $past(count_q) + 1'b1);

  count_shrinks_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop && !push && !flush_i |=> count_q == $past(count_q) - 1'b1);

  pointers_agree_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_q == '0 || count_q == FullCount |-> wr_ptr_q == rd_ptr_q);

  ready_only_with_room_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_ready_o |-> count_q != FullCount);

  flush_empties_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    flush_i |=> !out_valid_o);
  // verilog_format: on

endmodule
