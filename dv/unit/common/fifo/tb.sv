module tb;

  localparam int unsigned Depth = 5;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned Cycles = 20000;
  localparam int unsigned MinTransfers = 5000;

  typedef struct packed {
    logic [3:0]  tag;
    logic [27:0] payload;
  } item_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic flush = 1'b0;
  logic in_valid = 1'b0;
  logic in_ready;
  item_t in_data = '0;
  logic out_valid;
  logic out_ready = 1'b0;
  item_t out_data;
  logic [CountWidth-1:0] count;

  item_t model[$];
  int unsigned seed = 1;
  int unsigned errors = 0;
  int unsigned transfers = 0;
  int unsigned in_percent = 50;
  int unsigned out_percent = 50;
  int unsigned streak = 0;
  bit full_rate = 1'b0;
  bit streak_seen = 1'b0;
  bit in_taken = 1'b0;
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

  always #5 clk = ~clk;

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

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

  // stimulus, driven away from the sampling edge
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // reset from an edge, because an initializer does not trigger the flops
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      if (cycle % 1000 == 0) begin
        in_percent  = $urandom_range(10, 100);
        out_percent = $urandom_range(10, 100);
        full_rate   = cycle % 4000 == 0;
        if (full_rate) begin
          in_percent  = 100;
          out_percent = 100;
        end
      end

      flush = $urandom_range(0, 499) == 0;
      out_ready = $urandom_range(1, 100) <= out_percent;

      // hold an offered item until taken, unless the queue was flushed
      if (!in_valid || in_taken || flush) begin
        in_valid = $urandom_range(1, 100) <= in_percent;
        in_data  = item_t'($urandom());
      end

      // reset in mid-traffic once
      if (cycle == Cycles / 2) begin
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
    end

    if (transfers < MinTransfers) fail($sformatf("only %0d transfers", transfers));
    if (!streak_seen) fail("no full-throughput streak of 200 cycles");
    if (errors == 0) $display("TEST PASSED (%0d transfers)", transfers);
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
