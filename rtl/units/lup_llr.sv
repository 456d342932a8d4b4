module lup_llr
  import lup_pkg::*;
#(
  parameter cfg_t Cfg = CfgFr2
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  job_ctx_array_t                    job_ctx_i,
  input  eq_out_t                           in_i,
  output logic                              chunk_valid_o,
  input  logic                              chunk_ready_i,
  output chunk_t                            chunk_o,
  output logic                              credit_valid_o,
  output logic           [UserCntWidth-1:0] credit_entries_o,
  output stat_inc_t                         stat_o
);

  localparam int unsigned QueueEntries = int'(Cfg.llr_queue_entries);
  localparam int unsigned EntryWidth = $clog2(QueueEntries);
  localparam int unsigned EntryCountWidth = $clog2(QueueEntries + 1);
  localparam int unsigned TokenEntries = 2 * Slots;
  localparam int unsigned TokenCountWidth = $clog2(TokenEntries + 1);
  localparam int unsigned BitsPerUser = 8;
  localparam int unsigned BitIdxWidth = $clog2(BitsPerUser);
  localparam int unsigned LaneCountWidth = $clog2(Lanes + 1);
  localparam int unsigned Stages = 10;
  localparam int unsigned LoadStages = 6;
  localparam int unsigned StageZ = 3;
  localparam int unsigned StageV = 5;
  localparam int unsigned StageLlr = 9;
  localparam int unsigned LevelWidth = 17;
  localparam int unsigned LevelShift = 10;
  localparam int unsigned CountWidth = 8;
  localparam int unsigned EventWidth = $clog2(2 * Lanes + 1);
  // chunk RAM
  localparam int unsigned ChunkWords = BitsPerUser / 2;
  localparam int unsigned Banks = 2;
  localparam int unsigned WordsPerBank = ChunkWords / Banks;
  localparam int unsigned HalfWidth = $clog2(WordsPerBank);
  localparam int unsigned BankDepth = QueueEntries * WordsPerBank;
  localparam int unsigned RowWidth = $clog2(BankDepth);
  localparam int unsigned WordWidth = 2 * Lanes * LlrWidth;

  typedef logic [ChunkBytes-1:0][7:0] chunk_bytes_t;
  typedef logic [Lanes-1:0][LlrWidth-1:0] bit_bytes_t;
  // word j holds bits 2j and 2j+1 of every lane
  typedef bit_bytes_t [1:0] word_t;
  typedef logic [RowWidth-1:0] row_t;
  typedef logic [EntryWidth-1:0] entry_t;

  // queue entry without its bytes
  typedef struct packed {
    logic                    eoj;
    slot_t                   slot;
    group_t                  group;
    logic [SymWidth-1:0]     symbol;
    logic [UserIdxWidth-1:0] user;
    logic [7:0]              nbytes;
    logic [QmWidth-1:0]      bits;
  } head_t;

  // the chunk RAM takes a word's bank and half from bits 1 and 2 of the bit index
  if (ChunkWords != 4 || WordsPerBank != 2) begin : g_bad_queue
    $error("lup_llr: the chunk RAM holds four words a chunk in two banks");
  end

  // one cycle of the walk: a bit of one user, and an end-of-job token that may ride along
  typedef struct packed {
    logic                    valid;
    logic                    first;
    logic                    last;
    logic [BitIdxWidth-1:0]  bit_idx;
    logic [UserIdxWidth-1:0] user;
    logic [QmWidth-1:0]      bits;
    slot_t                   slot;
    group_t                  group;
    logic [SymWidth-1:0]     symbol;
    lane_mask_t              lane_mask;
    logic [7:0]              nbytes;
    logic                    token;
    slot_t                   token_slot;
    logic [CountWidth-1:0]   count;
  } op_t;

  // chunk bytes in memory order from the arriving words
  function automatic chunk_bytes_t place(chunk_bytes_t bytes, word_t [Banks-1:0] rdata,
                                         logic [Banks-1:0] arrive, logic [Banks-1:0] upper,
                                         logic [QmWidth-1:0] bits);
    chunk_bytes_t result;
    result = bytes;
    for (int m = 1; m <= 4; m++) begin
      if (bits == QmWidth'(2 * m)) begin
        for (int i = 2 * m * Lanes; i < ChunkBytes; i++) begin
          result[i] = 8'h00;
        end
        for (int l = 0; l < Lanes; l++) begin
          for (int q = 0; q < 2 * m; q++) begin
            if (arrive[(q/2)%Banks] && upper[(q/2)%Banks] == 1'((q / 2) / Banks)) begin
              result[l*2*m+q] = rdata[(q/2)%Banks][q%2][l];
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

  function automatic logic [7:0] chunk_size(logic [LaneCountWidth-1:0] lanes,
                                            logic [QmWidth-1:1] symbol_pairs);
    logic [7:0] size;
    size = '0;
    if (symbol_pairs[1]) size += 8'(lanes) << 1;
    if (symbol_pairs[2]) size += 8'(lanes) << 2;
    if (symbol_pairs[3]) size += 8'(lanes) << 3;
    return size;
  endfunction

  // frame walk, 8 cycles per user
  logic walk_q;
  logic [UserIdxWidth-1:0] user_q;
  logic [BitIdxWidth-1:0] bit_q;
  slot_t slot_q;
  group_t group_q;
  logic [SymWidth-1:0] symbol_q;
  lane_mask_t lane_mask_q;
  logic [UserCntWidth-1:0] users_q;
  logic [Users-1:0][QmWidth-1:0] qm_q;
  logic [LaneCountWidth-1:0] lane_count_q;
  logic walk_end;
  logic [UserCntWidth-1:0] ctx_users;
  logic [Users-1:0][QmWidth-1:0] ctx_qm;

  assign ctx_users = job_ctx_i[in_i.tag.slot].users;
  assign ctx_qm = job_ctx_i[in_i.tag.slot].qm;
  assign walk_end = walk_q && bit_q == BitIdxWidth'(BitsPerUser - 1) &&
      UserCntWidth'(user_q) == users_q - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q       <= 1'b0;
      user_q       <= '0;
      bit_q        <= '0;
      slot_q       <= '0;
      group_q      <= '0;
      symbol_q     <= '0;
      lane_mask_q  <= '0;
      users_q      <= '0;
      qm_q         <= '0;
      lane_count_q <= '0;
    end else if (in_i.done) begin
      walk_q       <= ctx_users != '0;
      user_q       <= '0;
      bit_q        <= '0;
      slot_q       <= in_i.tag.slot;
      group_q      <= in_i.tag.group;
      symbol_q     <= in_i.tag.index;
      lane_mask_q  <= in_i.tag.lane_mask;
      users_q      <= ctx_users;
      qm_q         <= ctx_qm;
      lane_count_q <= LaneCountWidth'($countones(in_i.tag.lane_mask));
    end else if (walk_q) begin
      bit_q <= bit_q + 1'b1;
      if (bit_q == BitIdxWidth'(BitsPerUser - 1)) begin
        user_q <= user_q + 1'b1;
        walk_q <= !walk_end;
      end
    end
  end

  // end-of-job tokens wait behind the frame walked when they arrived
  logic token_out_valid;
  slot_t token_out_slot;
  logic token_in_ready;
  logic [TokenCountWidth-1:0] token_count;
  logic [TokenCountWidth-1:0] blocked_q;
  logic token_pop;

  lup_fifo #(
    .Depth (TokenEntries),
    .data_t(slot_t)
  ) u_token_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (in_i.eoj),
    .in_ready_o (token_in_ready),
    .in_data_i  (in_i.eoj_slot),
    .out_valid_o(token_out_valid),
    .out_ready_i(token_pop),
    .out_data_o (token_out_slot),
    .count_o    (token_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blocked_q <= '0;
    end else if (walk_end) begin
      blocked_q <= '0;
    end else if (in_i.eoj && walk_q) begin
      blocked_q <= blocked_q + 1'b1;
    end
  end

  // a token may not share the cycle in which a user's chunk completes
  assign token_pop = token_out_valid && token_count > blocked_q &&
      !(walk_q && bit_q == BitIdxWidth'(BitsPerUser - 1));

  // issue
  op_t issue;
  op_t [Stages:1] op_q;
  op_t [Stages:0] op;

  always_comb begin
    issue            = '0;
    issue.valid      = walk_q;
    issue.first      = bit_q == '0;
    issue.last       = bit_q == BitIdxWidth'(BitsPerUser - 1);
    issue.bit_idx    = bit_q;
    issue.user       = user_q;
    issue.bits       = qm_q[user_q];
    issue.slot       = slot_q;
    issue.group      = group_q;
    issue.symbol     = symbol_q;
    issue.lane_mask  = lane_mask_q;
    issue.nbytes     = chunk_size(lane_count_q, qm_q[user_q][QmWidth-1:1]);
    issue.token      = token_pop;
    issue.token_slot = token_out_slot;
  end

  assign op = {op_q, issue};

  // lanes
  logic [LoadStages-1:0] load;
  logic [1:0] modulation;
  logic step;
  logic signed [LevelWidth-1:0] level;
  logic [Lanes-1:0][1:0] sat_z;
  logic [Lanes-1:0][1:0] sat_v;
  logic [Lanes-1:0] sat_llr;
  logic [Lanes-1:0][LlrWidth-1:0] llr;

  always_comb begin
    for (int k = 0; k < LoadStages; k++) begin
      load[k] = op[k].valid & op[k].first;
    end
  end

  assign modulation = 2'(op[0].bits[QmWidth-1:1] - 1'b1);
  assign step = op[StageV].valid && {1'b0, op[StageV].bit_idx} < op[StageV].bits;

  // level A_k * 2^10 of recursion step k = bit / 2, with A_k = 2^(Q/2 - k)
  assign level = (LevelWidth'(1) << (LevelShift + 32'(op[StageV].bits[QmWidth-1:1]))) >>
      op[StageV].bit_idx[BitIdxWidth-1:1];

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    lup_llr_lane #(
      .LevelWidth (LevelWidth),
      .LoadStages (LoadStages),
      .BitIdxWidth(BitIdxWidth)
    ) u_lane (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .x_i         (in_i.x[l][user_q]),
      .term_i      (in_i.terms[l][user_q]),
      .modulation_i(modulation),
      .load_i      (load),
      .step_i      (step),
      .bit_i       (op[StageV].bit_idx),
      .level_i     (level),
      .sat_z_o     (sat_z[l]),
      .sat_v_o     (sat_v[l]),
      .llr_o       (llr[l]),
      .sat_llr_o   (sat_llr[l])
    );
  end

  // walk pipeline, with the saturation events of each user added on the way
  logic [EventWidth-1:0] z_events;
  logic [EventWidth-1:0] v_events;
  logic [EventWidth-1:0] llr_events;

  always_comb begin
    z_events   = '0;
    v_events   = '0;
    llr_events = '0;
    for (int l = 0; l < Lanes; l++) begin
      if (op[StageZ].lane_mask[l]) begin
        z_events += EventWidth'(sat_z[l][1]) + EventWidth'(sat_z[l][0]);
      end
      if (op[StageV].lane_mask[l]) begin
        v_events += EventWidth'(sat_v[l][1]) + EventWidth'(sat_v[l][0]);
      end
      if (op[StageLlr].lane_mask[l]) begin
        llr_events += EventWidth'(sat_llr[l]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q <= '0;
    end else begin
      for (int k = 1; k <= Stages; k++) begin
        op_q[k] <= op[k-1];
      end
      if (op[StageZ].valid && op[StageZ].first) begin
        op_q[StageZ+1].count <= op[StageZ].count + CountWidth'(z_events);
      end
      if (op[StageV].valid && op[StageV].first) begin
        op_q[StageV+1].count <= op[StageV].count + CountWidth'(v_events);
      end
      if (op[StageLlr].valid && {1'b0, op[StageLlr].bit_idx} < op[StageLlr].bits) begin
        op_q[StageLlr+1].count <= op[StageLlr].count + CountWidth'(llr_events);
      end
    end
  end

  // output queue
  op_t done_op;
  logic push;
  logic chunk_push;
  head_t head_in;
  logic head_in_ready;
  logic head_valid;
  head_t head;
  logic [EntryCountWidth-1:0] head_count;

  assign done_op = op[Stages];
  assign chunk_push = done_op.valid && done_op.last;
  assign push = chunk_push || done_op.token;

  // chunk words, written as the lanes produce them
  bit_bytes_t llr_masked;
  bit_bytes_t llr_even_q;
  logic word_write;
  word_t wr_word;
  entry_t wr_entry_q;
  entry_t rd_entry_q;
  logic [EntryCountWidth-1:0] data_count_q;
  logic [Banks-1:0] bank_wr;
  logic [Banks-1:0] bank_rd;
  logic [Banks-1:0] bank_req;
  row_t [Banks-1:0] bank_row;
  word_t [Banks-1:0] bank_rdata;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      llr_masked[l] = op[StageLlr].lane_mask[l] ? llr[l] : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (op[StageLlr].valid && !op[StageLlr].bit_idx[0]) begin
      llr_even_q <= llr_masked;
    end
  end

  assign word_write = op[StageLlr].valid && op[StageLlr].bit_idx[0] &&
      {1'b0, op[StageLlr].bit_idx} < op[StageLlr].bits;
  assign wr_word = {llr_masked, llr_even_q};

  // output stage
  logic out_have_q;
  head_t out_head_q;
  chunk_bytes_t out_bytes_q;
  logic [ChunkWords-1:0] pending_q;
  logic [Banks-1:0] arrive_q;
  logic [Banks-1:0] arrive_upper_q;
  logic leave;
  logic head_pop;
  logic [ChunkWords-1:0] pending;
  logic [ChunkWords-1:0] rd_words;
  logic [Banks-1:0] rd_upper;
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
      bank_wr[b]  = word_write && op[StageLlr].bit_idx[1] == 1'(b);
      rd_upper[b] = !pending[b];
      bank_rd[b]  = (pending[b] || pending[b+Banks]) && !bank_wr[b];
      if (bank_rd[b]) begin
        rd_words[b+Banks*int'(rd_upper[b])] = 1'b1;
      end
      bank_req[b] = bank_wr[b] || bank_rd[b];
      bank_row[b] = bank_wr[b] ? {wr_entry_q, HalfWidth'(op[StageLlr].bit_idx[2])} :
          {rd_entry_q, HalfWidth'(rd_upper[b])};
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

  // banks, words 0 and 2 in bank 0
  lup_ram_sp #(
    .Depth(BankDepth),
    .Width(WordWidth)
  ) u_chunk_bank0 (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (bank_req[0]),
    .we_i   (bank_wr[0]),
    .addr_i (bank_row[0]),
    .wdata_i(wr_word),
    .rdata_o(bank_rdata[0])
  );

  lup_ram_sp #(
    .Depth(BankDepth),
    .Width(WordWidth)
  ) u_chunk_bank1 (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (bank_req[1]),
    .we_i   (bank_wr[1]),
    .addr_i (bank_row[1]),
    .wdata_i(wr_word),
    .rdata_o(bank_rdata[1])
  );

  // headers and tokens in queue order
  always_comb begin
    head_in = '0;
    if (done_op.token) begin
      head_in.eoj  = 1'b1;
      head_in.slot = done_op.token_slot;
    end else begin
      head_in.slot   = done_op.slot;
      head_in.group  = done_op.group;
      head_in.symbol = done_op.symbol;
      head_in.user   = done_op.user;
      head_in.nbytes = done_op.nbytes;
      head_in.bits   = done_op.bits;
    end
  end

  lup_fifo #(
    .Depth (QueueEntries),
    .data_t(head_t)
  ) u_head_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (push),
    .in_ready_o (head_in_ready),
    .in_data_i  (head_in),
    .out_valid_o(head_valid),
    .out_ready_i(head_pop),
    .out_data_o (head),
    .count_o    (head_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_have_q     <= 1'b0;
      out_head_q     <= '0;
      pending_q      <= '0;
      arrive_q       <= '0;
      arrive_upper_q <= '0;
    end else begin
      pending_q      <= pending & ~rd_words;
      arrive_q       <= bank_rd;
      arrive_upper_q <= rd_upper;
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
      out_bytes_q <= place(out_bytes_q, bank_rdata, arrive_q, arrive_upper_q, out_head_q.bits);
    end
  end

  logic unused_queue;
  assign unused_queue = ^{head_count, done_op.bit_idx, done_op.lane_mask};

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

  // statistics, one increment per chunk
  logic [CountWidth-1:0] user_count_q;
  logic [CountWidth-1:0] user_count_next;
  logic stat_valid_q;
  slot_t stat_slot_q;
  logic [CountWidth-1:0] stat_count_q;

  assign user_count_next = (done_op.first ? '0 : user_count_q) + done_op.count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      user_count_q <= '0;
      stat_valid_q <= 1'b0;
      stat_slot_q  <= '0;
      stat_count_q <= '0;
    end else begin
      stat_valid_q <= done_op.valid & done_op.last;
      if (done_op.valid) begin
        user_count_q <= user_count_next;
      end
      if (done_op.valid && done_op.last) begin
        stat_slot_q  <= done_op.slot;
        stat_count_q <= user_count_next;
      end
    end
  end

  assign stat_o = '{
          valid: stat_valid_q,
          slot: stat_slot_q,
          saturations: StatIncWidth'(stat_count_q),
          floors: '0,
          gated: '0
      };

  // assertions
  // verilog_format: off
  queue_never_overflows_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    push |-> head_in_ready)
  else $error("lup_llr: output queue overflow, the feeder's credit is wrong");

  queue_holds_its_credit_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_count + EntryCountWidth'(out_have_q) <= EntryCountWidth'(QueueEntries))
  else $error("lup_llr: more queue entries than credits");

  chunk_slot_free_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    word_write |-> data_count_q < EntryCountWidth'(QueueEntries))
  else $error("lup_llr: chunk word written over an entry not yet read");

  chunk_data_ahead_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_pop && !head.eoj |-> data_count_q != '0)
  else $error("lup_llr: chunk header ahead of its data");

  data_count_bounded_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    data_count_q <= EntryCountWidth'(QueueEntries))
  else $error("lup_llr: chunk RAM holds more entries than it has slots");

  reads_in_fetch_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (pending_q != '0 || arrive_q != '0) |-> out_have_q)
  else $error("lup_llr: chunk words read outside a fetch");

  tokens_never_overflow_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_i.eoj |-> token_in_ready)
  else $error("lup_llr: more end-of-job tokens pending than job slots allow");

  blocked_bounded_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    blocked_q <= token_count)
  else $error("lup_llr: more blocked tokens than tokens");

  frame_after_walk_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_i.done |-> !walk_q || walk_end)
  else $error("lup_llr: frame result arrived before the last one was walked");

  done_not_token_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(in_i.done && in_i.eoj))
  else $error("lup_llr: frame result and token in one cycle");

  y_frames_only_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_i.done |-> in_i.tag.kind == FrameY)
  else $error("lup_llr: result of an H frame");

  modulation_valid_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    op[0].valid |-> op[0].bits inside {4'd2, 4'd4, 4'd6, 4'd8})
  else $error("lup_llr: user %0d has %0d bits per symbol", op[0].user, op[0].bits);

  one_push_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(done_op.valid && done_op.last && done_op.token))
  else $error("lup_llr: chunk and token completed in one cycle");

  chunk_held_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    chunk_valid_o && !chunk_ready_i |=> chunk_valid_o && $stable(chunk_o))
  else $error("lup_llr: chunk dropped or changed before it was taken");

  credit_per_entry_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    chunk_valid_o && chunk_ready_i |=> credit_valid_o && credit_entries_o == 1)
  else $error("lup_llr: entry left without returning its credit");

  for (genvar b = 0; b < Banks; b++) begin : g_bank_assert
    bank_one_access_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(bank_wr[b] && bank_rd[b]))
    else $error("lup_llr: chunk bank %0d read and written in one cycle", b);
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
      written_sig_q[wr_entry_q] <= '{done_op.slot, done_op.group, done_op.symbol, done_op.user};
    end
  end

  assign head_sig = '{head.slot, head.group, head.symbol, head.user};
  assign out_sig  = '{out_head_q.slot, out_head_q.group, out_head_q.symbol, out_head_q.user};

  // verilog_format: off
  chunk_order_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    bank_rd != '0 |-> written_sig_q[rd_entry_q] == (head_pop ? head_sig : out_sig))
  else $error("lup_llr: chunk read from data slot %0d, which holds another chunk", rd_entry_q);
  // verilog_format: on
`endif

endmodule
