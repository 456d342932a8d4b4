module tb;

  localparam int unsigned Width = 8;
  localparam int unsigned Instances = 2;
  localparam int unsigned Cycles = 40000;
  localparam int unsigned EpochItems = 200;
  localparam int unsigned MinPasses = 50;

  typedef logic [Width-1:0] data_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [Instances-1:0] flush = '0;
  logic [Instances-1:0] in_valid = '0;
  data_t in_data[Instances];
  logic [Instances-1:0] out_ready = '0;
  data_t token_a;
  data_t token_b;

  int unsigned seed = 1;
  int unsigned errors = 0;
  int unsigned passes_a[Instances];
  int unsigned passes_b[Instances];
  data_t next_item[Instances];
  int unsigned epoch_items[Instances];
  int unsigned in_percent[Instances];
  int unsigned out_percent[Instances];

  always #5 clk = ~clk;

  // property wrappers at two depths, one of them not a power of two
  lup_fifo_props #(
    .Depth(4),
    .Width(Width)
  ) u_depth4 (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .flush_i    (flush[0]),
    .in_valid_i (in_valid[0]),
    .in_data_i  (in_data[0]),
    .out_ready_i(out_ready[0]),
    .token_a_i  (token_a),
    .token_b_i  (token_b)
  );

  lup_fifo_props #(
    .Depth(3),
    .Width(Width)
  ) u_depth3 (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .flush_i    (flush[1]),
    .in_valid_i (in_valid[1]),
    .in_data_i  (in_data[1]),
    .out_ready_i(out_ready[1]),
    .token_a_i  (token_a),
    .token_b_i  (token_b)
  );

  logic [Instances-1:0] in_ready;
  logic [Instances-1:0] out_valid;
  data_t out_data[Instances];

  assign in_ready[0]  = u_depth4.in_ready;
  assign out_valid[0] = u_depth4.out_valid;
  assign out_data[0]  = u_depth4.out_data;
  assign in_ready[1]  = u_depth3.in_ready;
  assign out_valid[1] = u_depth3.out_valid;
  assign out_data[1]  = u_depth3.out_data;

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // tokens passing the output, counted to show that the properties were exercised
  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < Instances; i++) begin
        if (out_valid[i] && out_ready[i] && !flush[i]) begin
          if (out_data[i] == token_a) begin
            passes_a[i]++;
          end
          if (out_data[i] == token_b) begin
            passes_b[i]++;
          end
        end
      end
    end
  end

  // Item values count up, and an epoch ends with a flush after EpochItems
  // pushes, so no value enters twice between flushes, as the proof assumes.
  // The input is held across a flush because the design checks the handshake
  // up to the flush cycle.
  task automatic drive(int i);
    bit pushed;
    pushed = in_valid[i] && in_ready[i];
    if (pushed) begin
      next_item[i]++;
    end
    if (flush[i]) begin
      epoch_items[i] = 0;
    end else if (pushed) begin
      epoch_items[i]++;
    end

    if (!flush[i] && epoch_items[i] == EpochItems) begin
      flush[i] <= 1'b1;
    end else begin
      flush[i] <= !flush[i] && chance(1);
    end
    if (!in_valid[i] || pushed) begin
      in_valid[i] <= chance(in_percent[i]);
      in_data[i]  <= next_item[i];
    end

    out_ready[i] <= chance(out_percent[i]);
    if (chance(1)) begin
      in_percent[i]  = chance(30) ? 100 : $urandom_range(10, 100);
      out_percent[i] = chance(30) ? 100 : $urandom_range(10, 100);
    end
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    token_a = data_t'($urandom_range(2 ** Width - 1));
    token_b = data_t'($urandom_range(2 ** Width - 2));
    if (token_b >= token_a) begin
      token_b++;
    end
    for (int i = 0; i < Instances; i++) begin
      in_data[i] = '0;
      next_item[i] = '0;
      epoch_items[i] = 0;
      passes_a[i] = 0;
      passes_b[i] = 0;
      in_percent[i] = 50;
      out_percent[i] = 50;
    end

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int c = 0; c < Cycles; c++) begin
      @(posedge clk);
      for (int i = 0; i < Instances; i++) begin
        drive(i);
      end
      // one reset in the middle of the run
      if (c == Cycles / 2) begin
        rst_n <= 1'b0;
        for (int i = 0; i < Instances; i++) begin
          epoch_items[i] = 0;
          in_valid[i] <= 1'b0;
          flush[i] <= 1'b0;
        end
        @(posedge clk);
        rst_n <= 1'b1;
      end
    end

    for (int i = 0; i < Instances; i++) begin
      $display("instance %0d: token a passed %0d times, token b %0d times", i, passes_a[i],
               passes_b[i]);
      if (passes_a[i] < MinPasses || passes_b[i] < MinPasses) begin
        errors++;
        $error("instance %0d: tokens passed too rarely to exercise the properties", i);
      end
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
