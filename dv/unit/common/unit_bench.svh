  logic clk;
  logic rst_n;
  longint cycle;
  int errors;
  int seed;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic int pick(int n);
    return int'($urandom_range(n - 1, 0));
  endfunction

  // seed from +seed=N, 1 without it
  task automatic start_bench();
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
  endtask

  // reset from time 0, released at the fifth edge
  task automatic apply_reset();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
  endtask

  task automatic finish_test();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  endtask
