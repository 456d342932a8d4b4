module lup_llr_queue
  import lup_pkg::*;
#(
  parameter cfg_t        Cfg          = CfgFr2,
  parameter int unsigned ChunkWords   = 4,
  parameter int unsigned WordIdxWidth = $clog2(ChunkWords)
) (
  input  logic                                                  clk_i,
  input  logic                                                  rst_ni,
  input  logic                                                  push_i,
  input  logic                                                  push_eoj_i,
  input  slot_t                                                 push_slot_i,
  input  group_t                                                push_group_i,
  input  logic   [       SymWidth-1:0]                          push_symbol_i,
  input  logic   [   UserIdxWidth-1:0]                          push_user_i,
  input  logic   [ChunkCountWidth-1:0]                          push_nbytes_i,
  input  logic   [        QmWidth-1:0]                          push_bits_i,
  input  logic                                                  word_write_i,
  input  logic   [   WordIdxWidth-1:0]                          word_idx_i,
  input  logic   [                1:0][Lanes-1:0][LlrWidth-1:0] word_i,
  output logic                                                  chunk_valid_o,
  input  logic                                                  chunk_ready_i,
  output chunk_t                                                chunk_o,
  output logic                                                  credit_valid_o,
  output logic   [   UserCntWidth-1:0]                          credit_entries_o
);

  localparam int unsigned QueueEntries = int'(Cfg.llr_queue_entries);
  localparam int unsigned EntryWidth = $clog2(QueueEntries);
  localparam int unsigned EntryCountWidth = $clog2(QueueEntries + 1);
  // four banks let the 16-layer walk write a word every cycle beside the reads
  localparam int unsigned Banks = 4;
  localparam int unsigned BankIdxWidth = $clog2(Banks);
  localparam int unsigned BankDepth = QueueEntries;
  localparam int unsigned WordWidth = 2 * Lanes * LlrWidth;
  // last word of a chunk read at most this many cycles after its header is taken
  localparam int unsigned ReadDelay = 1;

  typedef logic [ChunkBytes-1:0][7:0] chunk_bytes_t;
  typedef logic [Lanes-1:0][LlrWidth-1:0] bit_bytes_t;
  typedef bit_bytes_t [1:0] word_t;
  typedef logic [EntryWidth-1:0] entry_t;

  // queue entry without its bytes
  typedef struct packed {
    logic                       eoj;
    slot_t                      slot;
    group_t                     group;
    logic [SymWidth-1:0]        symbol;
    logic [UserIdxWidth-1:0]    user;
    logic [ChunkCountWidth-1:0] nbytes;
    logic [QmWidth-1:0]         bits;
  } head_t;

  if (ChunkWords != 4 || Banks != ChunkWords) begin : g_bad_queue
    $error("lup_llr_queue: a chunk takes four words, one in each bank");
  end

  // chunk bytes in memory order from the arriving words
  function automatic chunk_bytes_t place(chunk_bytes_t bytes, word_t [Banks-1:0] rdata,
                                         logic [Banks-1:0] arrive, logic [QmWidth-1:0] bits);
    chunk_bytes_t result;
    result = bytes;
    for (int m = 1; m <= 4; m++) begin
      if (bits == QmWidth'(2 * m)) begin
        for (int i = 2 * m * Lanes; i < ChunkBytes; i++) begin
          result[i] = 8'h00;
        end
        for (int l = 0; l < Lanes; l++) begin
          for (int q = 0; q < 2 * m; q++) begin
            if (arrive[q/2]) begin
              result[l*2*m+q] = rdata[q/2][q%2][l];
            end
          end
        end
      end
    end
    return result;
  endfunction

  // words to read
  function automatic logic [ChunkWords-1:0] chunk_words(logic eoj, logic [QmWidth-1:0] bits);
    logic [ChunkWords-1:0] words;
    words = '0;
    for (int j = 0; j < ChunkWords; j++) begin
      words[j] = !eoj && 32'(bits) > 2 * j;
    end
    return words;
  endfunction

  // headers and tokens in queue order
  logic chunk_push;
  head_t head_in;
  logic head_in_ready;
  logic head_valid;
  head_t head;
  logic head_pop;
  logic [EntryCountWidth-1:0] head_count;

  assign chunk_push = push_i && !push_eoj_i;

  always_comb begin
    head_in      = '0;
    head_in.eoj  = push_eoj_i;
    head_in.slot = push_slot_i;
    if (!push_eoj_i) begin
      head_in.group  = push_group_i;
      head_in.symbol = push_symbol_i;
      head_in.user   = push_user_i;
      head_in.nbytes = push_nbytes_i;
      head_in.bits   = push_bits_i;
    end
  end

  lup_fifo #(
    .Depth (QueueEntries),
    .data_t(head_t)
  ) u_head_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (push_i),
    .in_ready_o (head_in_ready),
    .in_data_i  (head_in),
    .out_valid_o(head_valid),
    .out_ready_i(head_pop),
    .out_data_o (head),
    .count_o    (head_count)
  );

  // chunk words, word j in bank j
  entry_t wr_entry_q;
  entry_t rd_entry_q;
  logic [EntryCountWidth-1:0] data_count_q;
  logic [BankIdxWidth-1:0] wr_bank;
  logic [Banks-1:0] bank_wr;
  logic [Banks-1:0] bank_rd;
  logic [Banks-1:0] bank_req;
  entry_t [Banks-1:0] bank_row;
  word_t [Banks-1:0] bank_rdata;

  assign wr_bank = BankIdxWidth'(word_idx_i);

  // output stage
  logic out_have_q;
  head_t out_head_q;
  chunk_bytes_t out_bytes_q;
  logic [ChunkWords-1:0] pending_q;
  logic [Banks-1:0] arrive_q;
  logic leave;
  logic [ChunkWords-1:0] pending;
  logic [ChunkWords-1:0] rd_words;
  logic release_entry;

  assign chunk_valid_o = out_have_q && pending_q == '0 && arrive_q == '0;
  assign leave = chunk_valid_o && chunk_ready_i;
  assign head_pop = head_valid && (!out_have_q || leave);

  // The walk cannot wait, so a write always has its bank and a read of that
  // bank waits a cycle.
  always_comb begin
    pending  = head_pop ? chunk_words(head.eoj, head.bits) : pending_q;
    rd_words = '0;
    for (int b = 0; b < Banks; b++) begin
      bank_wr[b]  = word_write_i && wr_bank == BankIdxWidth'(b);
      bank_rd[b]  = pending[b] && !bank_wr[b];
      rd_words[b] = bank_rd[b];
      bank_req[b] = bank_wr[b] || bank_rd[b];
      bank_row[b] = bank_wr[b] ? wr_entry_q : rd_entry_q;
    end
  end

  // data slot free after its last read
  assign release_entry = pending != '0 && (pending & ~rd_words) == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_entry_q   <= '0;
      rd_entry_q   <= '0;
      data_count_q <= '0;
    end else begin
      if (chunk_push) begin
        wr_entry_q <= wr_entry_q == EntryWidth'(QueueEntries - 1) ? '0 : wr_entry_q + 1'b1;
      end
      if (release_entry) begin
        rd_entry_q <= rd_entry_q == EntryWidth'(QueueEntries - 1) ? '0 : rd_entry_q + 1'b1;
      end
      data_count_q <= data_count_q + EntryCountWidth'(chunk_push) - EntryCountWidth'(release_entry);
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    lup_ram_sp #(
      .Depth(BankDepth),
      .Width(WordWidth)
    ) u_chunk_bank (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (bank_req[b]),
      .we_i   (bank_wr[b]),
      .addr_i (bank_row[b]),
      .wdata_i(word_i),
      .rdata_o(bank_rdata[b])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_have_q <= 1'b0;
      out_head_q <= '0;
      pending_q  <= '0;
      arrive_q   <= '0;
    end else begin
      pending_q <= pending & ~rd_words;
      arrive_q  <= bank_rd;
      if (head_pop) begin
        out_have_q <= 1'b1;
        out_head_q <= head;
      end else if (leave) begin
        out_have_q <= 1'b0;
      end
    end
  end

  // output bytes
  always_ff @(posedge clk_i) begin
    if (head_pop && head.eoj) begin
      out_bytes_q <= '0;
    end else if (arrive_q != '0) begin
      out_bytes_q <= place(out_bytes_q, bank_rdata, arrive_q, out_head_q.bits);
    end
  end

  assign chunk_o = '{
          eoj: out_head_q.eoj,
          slot: out_head_q.slot,
          group: out_head_q.group,
          symbol: out_head_q.symbol,
          user: out_head_q.user,
          nbytes: out_head_q.nbytes,
          bytes: out_bytes_q
      };

  // one credit per entry that leaves
  logic credit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= 1'b0;
    end else begin
      credit_q <= chunk_valid_o & chunk_ready_i;
    end
  end

  assign credit_valid_o   = credit_q;
  assign credit_entries_o = UserCntWidth'(credit_q);

  logic unused_queue;
  assign unused_queue = ^{head_count};

  // assertions
  // verilog_format: off
  queue_never_overflows_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_i |-> head_in_ready)
  else $error("lup_llr_queue: output queue overflow, the feeder's credit is wrong");

  queue_holds_its_credit_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_count + EntryCountWidth'(out_have_q) <= EntryCountWidth'(QueueEntries))
  else $error("lup_llr_queue: more queue entries than credits");

  chunk_slot_free_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    word_write_i |-> data_count_q < EntryCountWidth'(QueueEntries))
  else $error("lup_llr_queue: chunk word written over an entry not yet read");

  chunk_data_ahead_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_pop && !head.eoj |-> data_count_q != '0)
  else $error("lup_llr_queue: chunk header ahead of its data");

  data_count_bounded_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    data_count_q <= EntryCountWidth'(QueueEntries))
  else $error("lup_llr_queue: chunk RAM holds more entries than it has slots");

  reads_in_fetch_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (pending_q != '0 || arrive_q != '0) |-> out_have_q)
  else $error("lup_llr_queue: chunk words read outside a fetch");

  read_delay_bounded_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_pop && !head.eoj |-> ##[0:ReadDelay] release_entry)
  else $error("lup_llr_queue: chunk read waited more than %0d cycles", ReadDelay);

  chunk_held_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    chunk_valid_o && !chunk_ready_i |=> chunk_valid_o && $stable(chunk_o))
  else $error("lup_llr_queue: chunk dropped or changed before it was taken");

  credit_per_entry_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    chunk_valid_o && chunk_ready_i |=> credit_valid_o && credit_entries_o == 1)
  else $error("lup_llr_queue: entry left without returning its credit");

  for (genvar b = 0; b < Banks; b++) begin : g_bank_assert
    bank_one_access_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(bank_wr[b] && bank_rd[b]))
    else $error("lup_llr_queue: chunk bank %0d read and written in one cycle", b);
  end
  // verilog_format: on

`ifndef SYNTHESIS
  // chunk written into each data slot, to check the read order
  typedef struct packed {
    slot_t                   slot;
    group_t                  group;
    logic [SymWidth-1:0]     symbol;
    logic [UserIdxWidth-1:0] user;
  } chunk_sig_t;

  chunk_sig_t [QueueEntries-1:0] written_sig_q;
  chunk_sig_t head_sig;
  chunk_sig_t out_sig;

  always_ff @(posedge clk_i) begin
    if (chunk_push) begin
      written_sig_q[wr_entry_q] <= '{push_slot_i, push_group_i, push_symbol_i, push_user_i};
    end
  end

  assign head_sig = '{head.slot, head.group, head.symbol, head.user};
  assign out_sig  = '{out_head_q.slot, out_head_q.group, out_head_q.symbol, out_head_q.user};

  // verilog_format: off
  chunk_order_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    bank_rd != '0 |-> written_sig_q[rd_entry_q] == (head_pop ? head_sig : out_sig))
  else $error("lup_llr_queue: chunk read from data slot %0d, which holds another chunk",
              rd_entry_q);
  // verilog_format: on
`endif

endmodule
