  // The including bench declares item_t before this file, and drive_inputs(), which sets
  // out_ready and the offered item each cycle.

  localparam int unsigned Cycles = 20000;
  localparam int unsigned MinTransfers = 5000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic in_valid = 1'b0;
  logic in_ready;
  item_t in_data = '0;
  logic out_valid;
  logic out_ready = 1'b0;
  item_t out_data;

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

  always #5 clk = ~clk;

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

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

      drive_inputs();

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
