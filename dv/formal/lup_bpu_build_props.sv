module lup_bpu_build_props
  import lup_pkg::*;
#(
  parameter int unsigned RowCountWidth = AntIdxWidth + 1
) (
  input  logic                                   clk_i,
  input  logic                                   rst_ni,
  input  bpu_out_t [Bpus-1:0]                    bpu_i,
  input  logic     [Bpus-1:0]                    w_free_i,
  output logic     [Bpus-1:0]                    building_o,
  output logic     [Bpus-1:0][RowCountWidth-1:0] rows_o
);

  localparam logic [RowCountWidth-1:0] AllRows = RowCountWidth'(Antennas);

  // rows of the build so far
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      building_o <= '0;
      rows_o     <= '0;
    end else begin
      for (int k = 0; k < Bpus; k++) begin
        if (bpu_i[k].row_valid) begin
          building_o[k] <= 1'b1;
          rows_o[k]     <= rows_o[k] + 1'b1;
        end
        if (bpu_i[k].terms_valid) begin
          building_o[k] <= 1'b0;
          rows_o[k]     <= '0;
        end
      end
    end
  end

`ifdef FORMAL
  // a free half before the first row, 64 rows, then the terms
  always_comb begin
    for (int k = 0; k < Bpus; k++) begin
      assume (!(bpu_i[k].row_valid && bpu_i[k].terms_valid));
      if (bpu_i[k].row_valid) begin
        assume (building_o[k] ? rows_o[k] != AllRows : w_free_i[k]);
      end
      if (bpu_i[k].terms_valid) begin
        assume (building_o[k] && rows_o[k] == AllRows);
      end
    end
  end
`else
  // the bench must keep the assumptions of the proof
  for (genvar k = 0; k < Bpus; k++) begin : g_unit_check
    // verilog_format: off
    claim_free_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      bpu_i[k].row_valid && !building_o[k] |-> w_free_i[k]);

    rows_counted_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      bpu_i[k].row_valid |-> !bpu_i[k].terms_valid && rows_o[k] != AllRows);

    terms_after_rows_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      bpu_i[k].terms_valid |-> building_o[k] && rows_o[k] == AllRows);
    // verilog_format: on
  end
`endif

endmodule
