module lup_bpu_busy_props
  import lup_pkg::*;
(
  input  logic            clk_i,
  input  logic            rst_ni,
  input  logic [Bpus-1:0] aimed_i,
  input  logic [Bpus-1:0] done_i,
  output logic [Bpus-1:0] busy_o
);

  // basepoint units given an H frame and not yet done
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_o <= '0;
    end else begin
      busy_o <= (busy_o & ~done_i) | aimed_i;
    end
  end

`ifdef FORMAL
  // a basepoint unit is done only while busy
  always_comb begin
    if (rst_ni) begin
      assume ((done_i & ~busy_o) == '0);
    end
  end

  // no H frame reaches a busy unit
  always_comb begin
    if (rst_ni) begin
      assert ((aimed_i & busy_o) == '0);
    end
  end
`else
  // verilog_format: off
  h_to_idle_unit_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (aimed_i & busy_o) == '0);

  // the bench must keep the assumption of the proof
  done_after_h_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (done_i & ~busy_o) == '0);
  // verilog_format: on
`endif

endmodule
