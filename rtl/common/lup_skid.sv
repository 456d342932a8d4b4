module lup_skid #(
  parameter type data_t = logic
) (
  input  logic  clk_i,
  input  logic  rst_ni,
  input  logic  in_valid_i,
  output logic  in_ready_o,
  input  data_t in_data_i,
  output logic  out_valid_o,
  input  logic  out_ready_i,
  output data_t out_data_o
);

  logic  ready_q;
  logic  out_valid_q;
  logic  out_valid_d;
  logic  skid_valid_q;
  logic  skid_valid_d;
  data_t out_data_q;
  data_t skid_data_q;
  logic  in_fire;
  logic  out_load;

  // ready comes from a flop that resets low, so nothing is taken in reset
  assign in_ready_o = ready_q;
  assign in_fire = in_valid_i && ready_q;
  assign out_load = !out_valid_q || out_ready_i;

  always_comb begin
    out_valid_d  = out_valid_q;
    skid_valid_d = skid_valid_q;
    if (out_load) begin
      out_valid_d  = skid_valid_q || in_fire;
      skid_valid_d = 1'b0;
    end else if (in_fire) begin
      skid_valid_d = 1'b1;
    end
  end

  // flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q      <= 1'b0;
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      ready_q      <= !skid_valid_d;
      out_valid_q  <= out_valid_d;
      skid_valid_q <= skid_valid_d;
    end
  end

  // data, qualified by the flags
  always_ff @(posedge clk_i) begin
    if (out_load) begin
      if (skid_valid_q) begin
        out_data_q <= skid_data_q;
      end else if (in_fire) begin
        out_data_q <= in_data_i;
      end
    end else if (in_fire) begin
      skid_data_q <= in_data_i;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;

  // assertions
  // verilog_format: off
  in_held_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_data_i));

  out_held_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o));

  skid_only_when_stalled_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    skid_valid_q |-> out_valid_q);

  ready_tracks_skid_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    skid_valid_q |-> !ready_q);
  // verilog_format: on

endmodule
