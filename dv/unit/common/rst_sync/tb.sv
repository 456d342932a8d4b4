module tb;

  localparam int unsigned Stages = 2;
  localparam int unsigned Pulses = 200;

  logic clk = 1'b0;
  logic rst_in_n = 1'b1;
  logic rst_out_n;

  int unsigned seed = 1;
  int unsigned errors = 0;
  int unsigned edges_released = 0;
  int unsigned releases = 0;

  lup_rst_sync dut (
    .clk_i (clk),
    .rst_ni(rst_in_n),
    .rst_no(rst_out_n)
  );

  always #5 clk = ~clk;

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

  // count the edges seen since the input reset was released
  always @(posedge clk) begin
    if (rst_in_n) edges_released++;
    #1;
    if (rst_in_n && rst_out_n !== (edges_released >= Stages)) begin
      fail($sformatf("rst_no %b after %0d edges", rst_out_n, edges_released));
    end
    if (rst_in_n && edges_released == Stages) releases++;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // assert anywhere in the cycle, release anywhere in the cycle
    for (int unsigned pulse = 0; pulse < Pulses; pulse++) begin
      // the first pulse comes before the first edge, as the state is unknown until then
      #(pulse == 0 ? 1 : $urandom_range(1, 9));
      rst_in_n = 1'b0;
      edges_released = 0;
      #1;
      if (rst_out_n !== 1'b0) fail("reset output not asserted at once");
      #($urandom_range(0, 30));
      if (rst_out_n !== 1'b0) fail("reset output released while input is low");
      @(negedge clk);
      #($urandom_range(1, 4));
      rst_in_n = 1'b1;
      repeat ($urandom_range(Stages + 1, 12)) @(posedge clk);
    end
    #20;

    if (releases != Pulses) fail($sformatf("%0d releases checked, expected %0d", releases, Pulses));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
