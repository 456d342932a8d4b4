module ram_check #(
  parameter int unsigned Depth  = 16,
  parameter int unsigned Width  = 32,
  parameter int unsigned Cycles = 4000
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  input  int unsigned seed_i,
  output logic        done_o,
  output int unsigned errors_o
);

  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned MinHeldWrites = 100;

  logic req = 1'b0;
  logic we = 1'b0;
  logic [AddrWidth-1:0] addr = '0;
  logic [Width-1:0] wdata = '0;
  logic [Width-1:0] rdata;

  logic [Width-1:0] model[Depth];
  logic [Width-1:0] expected;
  bit read_done = 1'b0;
  bit last_was_read = 1'b0;
  int unsigned held_writes = 0;
  int unsigned reads = 0;

  lup_ram_sp #(
    .Depth(Depth),
    .Width(Width)
  ) dut (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (req),
    .we_i   (we),
    .addr_i (addr),
    .wdata_i(wdata),
    .rdata_o(rdata)
  );

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int unsigned i = 0; i < Width; i += 32) begin
      word = {word, $urandom()};
    end
    return word;
  endfunction

  // rdata must show the last read until the next read, also across writes
  always @(posedge clk_i) begin
    if (read_done && rdata !== expected) begin
      errors_o++;
      $error("%0dx%0d: rdata %h, expected %h", Depth, Width, rdata, expected);
    end
    if (req && !we) begin
      expected  = model[addr];
      read_done = 1'b1;
      reads++;
    end
    if (req && we) begin
      model[addr] = wdata;
      if (last_was_read) held_writes++;
    end
    if (req) last_was_read = !we;
  end

  initial begin
    errors_o = 0;
    done_o   = 1'b0;
    #1;
    void'($urandom(seed_i + Depth * 7 + Width));
    wait (rst_ni);

    // fill every word, then mix reads, writes and idle cycles
    for (int unsigned a = 0; a < Depth; a++) begin
      @(negedge clk_i);
      req = 1'b1;
      we = 1'b1;
      addr = AddrWidth'(a);
      wdata = random_word();
    end
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      int unsigned pick;
      @(negedge clk_i);
      pick = $urandom_range(0, 99);
      req = pick < 75;
      we = pick >= 40;
      addr = AddrWidth'($urandom_range(0, Depth - 1));
      wdata = random_word();
    end
    @(negedge clk_i);
    req = 1'b0;
    repeat (2) @(negedge clk_i);

    if (held_writes < MinHeldWrites || reads < Cycles / 4) begin
      errors_o++;
      $error("%0dx%0d: too few reads (%0d) or writes after reads (%0d)", Depth, Width, reads,
             held_writes);
    end
    done_o = 1'b1;
  end

endmodule
