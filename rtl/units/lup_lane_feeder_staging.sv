module lup_lane_feeder_staging
  import lup_pkg::*;
#(
  parameter int unsigned Banks         = 4,
  parameter int unsigned Words         = StagingWords,
  parameter int unsigned WordAddrWidth = StgAddrWidth,
  parameter int unsigned BankLsb       = 0
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     wr_valid_i,
  input  logic [WordAddrWidth-1:0] wr_addr_i,
  input  logic [  RdDataWidth-1:0] wr_data_i,
  input  logic                     rd_valid_i,
  input  logic [WordAddrWidth-1:0] rd_addr_i,
  output logic                     rd_valid_o,
  output logic [  RdDataWidth-1:0] rd_data_o
);

  localparam int unsigned BankWidth = $clog2(Banks);
  localparam int unsigned RowWidth = WordAddrWidth - BankWidth;
  localparam int unsigned BankDepth = Words / Banks;
  localparam logic [WordAddrWidth-1:0] LowMask = WordAddrWidth'((1 << BankLsb) - 1);

  typedef logic [BankWidth-1:0] bank_t;
  typedef logic [RowWidth-1:0] row_t;

  function automatic bank_t bank_of(logic [WordAddrWidth-1:0] addr);
    return bank_t'(addr >> BankLsb);
  endfunction

  // the bank bits taken out of the word address
  function automatic row_t row_of(logic [WordAddrWidth-1:0] addr);
    return row_t'(((addr >> (BankLsb + BankWidth)) << BankLsb) | (addr & LowMask));
  endfunction

  // incoming write stage
  logic                                       in_valid_q;
  logic  [WordAddrWidth-1:0]                  in_addr_q;
  logic  [  RdDataWidth-1:0]                  in_data_q;

  // write deferred by a read of its bank
  logic                                       hold_valid_q;
  logic  [WordAddrWidth-1:0]                  hold_addr_q;
  logic  [  RdDataWidth-1:0]                  hold_data_q;

  logic  [        Banks-1:0]                  rd_hit;
  logic  [        Banks-1:0]                  hold_hit;
  logic  [        Banks-1:0]                  in_hit;
  logic                                       hold_written;
  logic                                       in_written;

  logic  [        Banks-1:0]                  bank_req;
  logic  [        Banks-1:0]                  bank_we;
  row_t  [        Banks-1:0]                  bank_addr;
  logic  [        Banks-1:0][RdDataWidth-1:0] bank_wdata;
  logic  [        Banks-1:0][RdDataWidth-1:0] bank_rdata;

  logic                                       rd_valid_q;
  bank_t                                      rd_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_addr_q  <= '0;
    end else begin
      in_valid_q <= wr_valid_i;
      in_addr_q  <= wr_addr_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_valid_i) begin
      in_data_q <= wr_data_i;
    end
  end

  // bank arbitration
  // A read always wins its bank, so a frame's read-out keeps its schedule. The losing write
  // waits one cycle in the hold register. Writes arrive in ring order and read-out never
  // reads one bank in two consecutive cycles, so the hold register drains before it is needed
  // again.
  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      rd_hit[b] = rd_valid_i && (bank_of(rd_addr_i) == bank_t'(b));
      hold_hit[b] = hold_valid_q && (bank_of(hold_addr_q) == bank_t'(b)) && !rd_hit[b];
      in_hit[b] = in_valid_q && (bank_of(in_addr_q) == bank_t'(b)) && !rd_hit[b] &&
          !(hold_valid_q && (bank_of(hold_addr_q) == bank_t'(b)));

      bank_req[b] = rd_hit[b] || hold_hit[b] || in_hit[b];
      bank_we[b] = hold_hit[b] || in_hit[b];
      bank_addr[b] = rd_hit[b] ? row_of(rd_addr_i) :
          hold_hit[b] ? row_of(hold_addr_q) : row_of(in_addr_q);
      bank_wdata[b] = hold_hit[b] ? hold_data_q : in_data_q;
    end
  end

  assign hold_written = |hold_hit;
  assign in_written   = |in_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      hold_addr_q  <= '0;
    end else if (in_valid_q && !in_written) begin
      hold_valid_q <= 1'b1;
      hold_addr_q  <= in_addr_q;
    end else if (hold_written) begin
      hold_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_q && !in_written) begin
      hold_data_q <= in_data_q;
    end
  end

  // banks
  for (genvar b = 0; b < Banks; b++) begin : g_bank
    lup_ram_sp #(
      .Depth(BankDepth),
      .Width(RdDataWidth)
    ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (bank_req[b]),
      .we_i   (bank_we[b]),
      .addr_i (bank_addr[b]),
      .wdata_i(bank_wdata[b]),
      .rdata_o(bank_rdata[b])
    );
  end

  // read data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_bank_q  <= '0;
      rd_valid_o <= 1'b0;
    end else begin
      rd_valid_q <= rd_valid_i;
      rd_bank_q  <= bank_of(rd_addr_i);
      rd_valid_o <= rd_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_q) begin
      rd_data_o <= bank_rdata[rd_bank_q];
    end
  end

  // assertions
  hold_no_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(in_valid_q && !in_written && hold_valid_q && !hold_written))
  else $error("staging write lost: hold register still full");

  read_not_in_flight_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_valid_i |-> !(in_valid_q && (in_addr_q == rd_addr_i)) &&
                   !(hold_valid_q && (hold_addr_q == rd_addr_i)) &&
                   !(wr_valid_i && (wr_addr_i == rd_addr_i)))
  else $error("staging read of a word whose write is still in flight");

  read_banks_alternate_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i ##1 rd_valid_i |-> bank_of(
      rd_addr_i
  ) != $past(
      bank_of(rd_addr_i)
  ))
  else $error("read-out hit one bank in consecutive cycles");

  bank_onehot_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rd_hit));

endmodule
