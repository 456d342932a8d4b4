module tb;

  localparam int unsigned Capacity = 2;

  typedef logic [35:0] item_t;

  `include "stream_bench.svh"

  lup_skid #(
    .data_t(item_t)
  ) dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .in_valid_i (in_valid),
    .in_ready_o (in_ready),
    .in_data_i  (in_data),
    .out_valid_o(out_valid),
    .out_ready_i(out_ready),
    .out_data_o (out_data)
  );

  // scoreboard, sampled before the edge updates the design
  always @(posedge clk) begin
    in_taken = in_valid && in_ready && rst_n;
    if (rst_n) begin
      if (out_valid !== (model.size() != 0))
        fail($sformatf("out_valid %b with %0d held", out_valid, model.size()));
      if (in_ready && model.size() >= Capacity) fail("ready while holding two items");
      if (out_valid && out_ready) begin
        if (out_data !== model[0]) fail($sformatf("popped %h, expected %h", out_data, model[0]));
        void'(model.pop_front());
        transfers++;
      end
      if (in_valid && in_ready) model.push_back(in_data);

      // one transfer every cycle while both sides run at full rate
      streak = full_rate && out_valid && out_ready && in_valid && in_ready ? streak + 1 : 0;
      if (streak >= 200) streak_seen = 1'b1;
    end else begin
      if (in_ready !== 1'b0 || out_valid !== 1'b0) fail("ready or valid high in reset");
      model.delete();
    end
  end

  function automatic void drive_inputs();
    out_ready = $urandom_range(1, 100) <= out_percent;

    // hold an offered item until taken
    if (!in_valid || in_taken) begin
      in_valid = $urandom_range(1, 100) <= in_percent;
      in_data  = {$urandom(), $urandom()};
    end
  endfunction

endmodule
