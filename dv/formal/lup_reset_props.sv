module lup_reset_props (
  input  logic clk_i,
  input  logic rst_ni,
  output logic settled_o
);

  // low in the first cycle out of reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_o <= 1'b0;
    end else begin
      settled_o <= 1'b1;
    end
  end

`ifdef FORMAL
  // every proof starts in reset
  logic init_q = 1'b1;

  always @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end
`endif

endmodule
