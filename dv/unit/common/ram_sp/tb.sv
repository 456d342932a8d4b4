module tb;

  localparam int unsigned Shapes = 6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned seed = 1;
  logic [Shapes-1:0] done;
  int unsigned errors[Shapes];

  always #5 clk = ~clk;

  // flops, flops with an odd depth, one shallow macro row of two tiles,
  // a part-used shallow macro, deep macros side by side, and two deep banks
  ram_check #(
    .Depth(16),
    .Width(32)
  ) u_flops (
    .clk_i(clk),
    .rst_ni(rst_n),
    .seed_i(seed),
    .done_o(done[0]),
    .errors_o(errors[0])
  );
  ram_check #(
    .Depth(48),
    .Width(40)
  ) u_flops_odd (
    .clk_i(clk),
    .rst_ni(rst_n),
    .seed_i(seed),
    .done_o(done[1]),
    .errors_o(errors[1])
  );
  ram_check #(
    .Depth(64),
    .Width(512)
  ) u_shallow (
    .clk_i(clk),
    .rst_ni(rst_n),
    .seed_i(seed),
    .done_o(done[2]),
    .errors_o(errors[2])
  );
  ram_check #(
    .Depth(40),
    .Width(256)
  ) u_shallow_part (
    .clk_i(clk),
    .rst_ni(rst_n),
    .seed_i(seed),
    .done_o(done[3]),
    .errors_o(errors[3])
  );
  ram_check #(
    .Depth(256),
    .Width(768)
  ) u_deep (
    .clk_i(clk),
    .rst_ni(rst_n),
    .seed_i(seed),
    .done_o(done[4]),
    .errors_o(errors[4])
  );
  ram_check #(
    .Depth(512),
    .Width(256)
  ) u_banked (
    .clk_i(clk),
    .rst_ni(rst_n),
    .seed_i(seed),
    .done_o(done[5]),
    .errors_o(errors[5])
  );

  initial begin
    int unsigned total;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    wait (&done);
    total = 0;
    for (int i = 0; i < Shapes; i++) total += errors[i];
    if (total == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", total);
    $finish;
  end

  initial begin
    #1ms;
    $error("timeout");
    $finish;
  end

endmodule
