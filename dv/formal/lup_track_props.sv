module lup_track_props #(
  parameter type         key_t     = logic,
  parameter int unsigned OpenWidth = 8,
  parameter int unsigned PickEvery = 0
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 in_i,
  input  key_t                 in_key_i,
  input  logic                 out_i,
  input  logic                 pick_i,
  output logic [OpenWidth-1:0] open_o,
  output logic                 held_o,
  output key_t                 key_o,
  output logic [OpenWidth-1:0] ahead_o
);

  // The proof leaves pick_i undriven, so it chooses the tracked item freely. In the simulator
  // every PickEvery-th item is picked when PickEvery is set, or pick_i chooses.
  logic pick;

`ifdef FORMAL
  assign pick = pick_i;
`else
  if (PickEvery == 0) begin : g_pick_input
    assign pick = pick_i;
  end else begin : g_pick_count
    localparam int unsigned PickWidth = $clog2(PickEvery);

    logic [PickWidth-1:0] count_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= '0;
      end else begin
        count_q <= count_q + PickWidth'(in_i);
      end
    end

    assign pick = count_q == '0;
  end
`endif

  // Items enter and leave in order. One item, picked at its entry, is held until it leaves, with the number of items still ahead of it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_o  <= '0;
      held_o  <= 1'b0;
      key_o   <= '0;
      ahead_o <= '0;
    end else begin
      open_o <= open_o + OpenWidth'(in_i) - OpenWidth'(out_i);
      if (held_o) begin
        if (out_i) begin
          if (ahead_o == '0) begin
            held_o <= 1'b0;
          end else begin
            ahead_o <= ahead_o - 1'b1;
          end
        end
      end else if (in_i && pick) begin
        held_o  <= 1'b1;
        key_o   <= in_key_i;
        ahead_o <= open_o - OpenWidth'(out_i);
      end
    end
  end

endmodule
