module tb;

  localparam int unsigned Depth = 5;
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  typedef struct packed {
    logic [3:0]  tag;
    logic [27:0] payload;
  } item_t;

  `include "stream_bench.svh"

  logic flush = 1'b0;
  logic [CountWidth-1:0] count;
  bit after_reset = 1'b0;

  lup_fifo #(
    .Depth (Depth),
    .data_t(item_t)
  ) dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .flush_i    (flush),
    .in_valid_i (in_valid),
    .in_ready_o (in_ready),
    .in_data_i  (in_data),
    .out_valid_o(out_valid),
    .out_ready_i(out_ready),
    .out_data_o (out_data),
    .count_o    (count)
  );

  // scoreboard, sampled before the edge updates the design
  always @(posedge clk) begin
    in_taken = in_valid && in_ready && rst_n || flush;
    if (rst_n) begin
      if (out_valid !== (model.size() != 0))
        fail($sformatf("out_valid %b with %0d queued", out_valid, model.size()));
      if (in_ready !== (model.size() < Depth && !after_reset))
        fail($sformatf("in_ready %b with %0d queued", in_ready, model.size()));
      if (count !== CountWidth'(model.size()))
        fail($sformatf("count %0d, expected %0d", count, model.size()));
      if (out_valid && out_ready && model.size() != 0) begin
        if (out_data !== model[0]) fail($sformatf("popped %h, expected %h", out_data, model[0]));
      end

      if (flush) begin
        model.delete();
      end else begin
        if (out_valid && out_ready && model.size() != 0) begin
          void'(model.pop_front());
          transfers++;
        end
        if (in_valid && in_ready) model.push_back(in_data);
      end

      // one pop every cycle while both sides run at full rate
      streak = full_rate && out_valid && out_ready ? streak + 1 : 0;
      if (streak >= 200) streak_seen = 1'b1;
    end else begin
      if (in_ready !== 1'b0 || out_valid !== 1'b0) fail("ready or valid high in reset");
      model.delete();
    end
    after_reset = !rst_n;
  end

  function automatic void drive_inputs();
    flush = $urandom_range(0, 499) == 0;
    out_ready = $urandom_range(1, 100) <= out_percent;

    // hold an offered item until taken, unless the queue was flushed
    if (!in_valid || in_taken || flush) begin
      in_valid = $urandom_range(1, 100) <= in_percent;
      in_data  = item_t'($urandom());
    end
  endfunction

endmodule
