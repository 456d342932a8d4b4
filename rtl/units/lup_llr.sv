module lup_llr
  import lup_pkg::*;
#(
  parameter cfg_t Cfg = CfgFr2
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  job_ctx_array_t                    job_ctx_i,
  input  eq_out_t                           in_i,
  input  pic_out_t                          pic_i,
  output logic                              chunk_valid_o,
  input  logic                              chunk_ready_i,
  output chunk_t                            chunk_o,
  output logic                              credit_valid_o,
  output logic           [UserCntWidth-1:0] credit_entries_o,
  output stat_inc_t                         stat_o
);

  localparam int unsigned TokenEntries = 2 * Slots;
  localparam int unsigned TokenCountWidth = $clog2(TokenEntries + 1);
  localparam int unsigned BitsPerUser = 8;
  // the 16-layer walk takes the I and Q bits of a pair in one cycle
  localparam int unsigned Llrs = Users > 8 ? 2 : 1;
  localparam int unsigned Steps = BitsPerUser / Llrs;
  localparam int unsigned StepWidth = $clog2(Steps);
  localparam int unsigned LaneCountWidth = $clog2(Lanes + 1);
  localparam int unsigned Stages = 10;
  localparam int unsigned LoadStages = 6;
  localparam int unsigned StageZ = 3;
  localparam int unsigned StageV = 5;
  localparam int unsigned StageLlr = 9;
  localparam int unsigned StagePush = Llrs == 2 ? StageLlr : Stages;
  localparam int unsigned LevelWidth = 17;
  localparam int unsigned LevelShift = 10;
  localparam int unsigned CountWidth = 8;
  localparam int unsigned EventWidth = $clog2(2 * Lanes + 1);
  localparam int unsigned ChunkWords = BitsPerUser / 2;
  localparam int unsigned WordIdxWidth = $clog2(ChunkWords);
  // users whose mu, and whose x a cycle later, are read before the walk's copy
  // of the frame is made
  localparam int unsigned EarlyUsers = (PicDelay - PicOutOffset) / Steps + 1;
  localparam int unsigned EarlyUsersX = (PicDelay - PicOutOffset - 1) / Steps + 1;

  typedef logic [Lanes-1:0][LlrWidth-1:0] bit_bytes_t;
  // word j holds bits 2j and 2j+1 of every lane
  typedef bit_bytes_t [1:0] word_t;

  // one cycle of the walk: a step of one user, and an end-of-job token that may ride along
  typedef struct packed {
    logic                       valid;
    logic                       first;
    logic                       last;
    logic [StepWidth-1:0]       step;
    logic [UserIdxWidth-1:0]    user;
    logic [QmWidth-1:0]         bits;
    slot_t                      slot;
    group_t                     group;
    logic [SymWidth-1:0]        symbol;
    lane_mask_t                 lane_mask;
    logic [ChunkCountWidth-1:0] nbytes;
    logic                       token;
    slot_t                      token_slot;
    logic [CountWidth-1:0]      count;
  } op_t;

  if (Steps != WalkSteps) begin : g_bad_steps
    $error("lup_llr: the walk takes %0d cycles a user, lup_pic expects %0d", Steps, WalkSteps);
  end

  function automatic logic [ChunkCountWidth-1:0] chunk_size(logic [LaneCountWidth-1:0] lanes,
                                                            logic [QmWidth-1:1] symbol_pairs);
    logic [ChunkCountWidth-1:0] size;
    size = '0;
    if (symbol_pairs[1]) size += ChunkCountWidth'(lanes) << 1;
    if (symbol_pairs[2]) size += ChunkCountWidth'(lanes) << 2;
    if (symbol_pairs[3]) size += ChunkCountWidth'(lanes) << 3;
    return size;
  endfunction

  // fixed delay of every frame and token
  typedef struct packed {
    logic  done;
    slot_t eoj_slot;
  } arrival_t;

  // x and terms of the walked frame
  typedef struct packed {
    user_vec_t [Lanes-1:0] x;
    lane_terms_t           terms;
  } held_t;

  logic arrive_valid;
  arrival_t arrive;
  logic start;
  logic arrive_eoj;
  held_t held_q;

  lup_delay #(
    .Depth (PicDelay),
    .data_t(arrival_t)
  ) u_arrival (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(in_i.done || in_i.eoj),
    .data_i ('{done: in_i.done, eoj_slot: in_i.eoj_slot}),
    .valid_o(arrive_valid),
    .data_o (arrive)
  );

  assign start = arrive_valid && arrive.done;
  assign arrive_eoj = arrive_valid && !arrive.done;

  // The equalizer's register takes the next frame's sums 64 cycles after a
  // done, while the walk runs until PicDelay + 64 cycles after it, so the walk
  // reads a copy made as the frame leaves the delay line.
  always_ff @(posedge clk_i) begin
    if (start) begin
      held_q <= '{x: in_i.x, terms: in_i.terms};
    end
  end

  // frame walk, a user every Steps cycles
  logic walk_q;
  logic [UserIdxWidth-1:0] user_q;
  logic [StepWidth-1:0] step_q;
  slot_t slot_q;
  group_t group_q;
  logic [SymWidth-1:0] symbol_q;
  lane_mask_t lane_mask_q;
  logic [UserCntWidth-1:0] users_q;
  logic [Users-1:0][QmWidth-1:0] qm_q;
  logic [LaneCountWidth-1:0] lane_count_q;
  logic soft_q;
  logic walk_end;
  logic [UserCntWidth-1:0] ctx_users;
  logic [Users-1:0][QmWidth-1:0] ctx_qm;

  assign ctx_users = job_ctx_i[in_i.tag.slot].users;
  assign ctx_qm = job_ctx_i[in_i.tag.slot].qm;
  assign walk_end = walk_q && step_q == StepWidth'(Steps - 1) &&
      UserCntWidth'(user_q) == users_q - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q       <= 1'b0;
      user_q       <= '0;
      step_q       <= '0;
      slot_q       <= '0;
      group_q      <= '0;
      symbol_q     <= '0;
      lane_mask_q  <= '0;
      users_q      <= '0;
      qm_q         <= '0;
      lane_count_q <= '0;
      soft_q       <= 1'b0;
    end else if (start) begin
      walk_q       <= ctx_users != '0;
      user_q       <= '0;
      step_q       <= '0;
      slot_q       <= in_i.tag.slot;
      group_q      <= in_i.tag.group;
      symbol_q     <= in_i.tag.index;
      lane_mask_q  <= in_i.tag.lane_mask;
      users_q      <= ctx_users;
      qm_q         <= ctx_qm;
      lane_count_q <= LaneCountWidth'($countones(in_i.tag.lane_mask));
      soft_q       <= in_i.tag.soft_input;
    end else if (walk_q) begin
      step_q <= step_q + 1'b1;
      if (step_q == StepWidth'(Steps - 1)) begin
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
    .in_valid_i (arrive_eoj),
    .in_ready_o (token_in_ready),
    .in_data_i  (arrive.eoj_slot),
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
    end else if (arrive_eoj && walk_q) begin
      blocked_q <= blocked_q + 1'b1;
    end
  end

  // a token may not share the cycle in which a user's chunk completes
  assign token_pop = token_out_valid && token_count > blocked_q &&
      !(walk_q && step_q == StepWidth'(Steps - 1));

  // soft input: the beat's x and mu come from the equalizer's register until
  // the walk's copy is made, and from the copy after
  logic beat_early;
  logic [UserIdxWidth-1:0] x_user;
  logic x_early;
  cplx16_t [Lanes-1:0] beat_x;
  logic [Lanes-1:0][SinrMuWidth-1:0] beat_mu;
  lane_mask_t beat_mask;
  cplx16_t [Lanes-1:0] xs;
  logic [Lanes-1:0][1:0] xs_sat;
  logic [Lanes-1:0][SinrWidth-1:0] element_sinr;
  logic [EventWidth-1:0] xs_events;

  assign beat_early = pic_i.user < UserIdxWidth'(EarlyUsers);
  assign beat_mask  = beat_early ? in_i.tag.lane_mask : lane_mask_q;
  assign x_early    = x_user < UserIdxWidth'(EarlyUsersX);

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      beat_x[l] = x_early ? in_i.x[l][x_user] : held_q.x[l][x_user];
      beat_mu[l] = beat_early ? SinrMuWidth'(in_i.terms[l][pic_i.user].sinr) :
          SinrMuWidth'(held_q.terms[l][pic_i.user].sinr);
    end
  end

  lup_llr_soft #(
    .Steps(Steps)
  ) u_soft (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .pic_i      (pic_i),
    .x_user_o   (x_user),
    .x_i        (beat_x),
    .mu_i       (beat_mu),
    .lane_mask_i(beat_mask),
    .user_i     (user_q),
    .xs_o       (xs),
    .xs_sat_o   (xs_sat),
    .sinr_o     (element_sinr)
  );

  always_comb begin
    xs_events = '0;
    for (int l = 0; l < Lanes; l++) begin
      if (lane_mask_q[l]) begin
        xs_events += EventWidth'(xs_sat[l][1]) + EventWidth'(xs_sat[l][0]);
      end
    end
  end

  // issue
  op_t issue;
  op_t [Stages:1] op_q;
  op_t [Stages:0] op;

  always_comb begin
    issue            = '0;
    issue.valid      = walk_q;
    issue.first      = step_q == '0;
    issue.last       = step_q == StepWidth'(Steps - 1);
    issue.step       = step_q;
    issue.user       = user_q;
    issue.bits       = qm_q[user_q];
    issue.slot       = slot_q;
    issue.group      = group_q;
    issue.symbol     = symbol_q;
    issue.lane_mask  = lane_mask_q;
    issue.nbytes     = chunk_size(lane_count_q, qm_q[user_q][QmWidth-1:1]);
    issue.token      = token_pop;
    issue.token_slot = token_out_slot;
    issue.count      = soft_q && issue.first ? CountWidth'(xs_events) : '0;
  end

  assign op = {op_q, issue};

  // lanes
  logic [LoadStages-1:0] load;
  logic [1:0] modulation;
  logic step;
  logic [QmWidth-1:0] v_bit;
  logic [QmWidth-1:0] llr_bit;
  logic [StepWidth-1:0] level_step;
  logic signed [LevelWidth-1:0] level;
  logic [Lanes-1:0][1:0] sat_z;
  logic [Lanes-1:0][1:0] sat_v;
  logic [Lanes-1:0][Llrs-1:0] sat_llr;
  logic [Lanes-1:0][Llrs-1:0][LlrWidth-1:0] llr;

  always_comb begin
    for (int k = 0; k < LoadStages; k++) begin
      load[k] = op[k].valid & op[k].first;
    end
  end

  assign modulation = 2'(op[0].bits[QmWidth-1:1] - 1'b1);
  // first bit of a step
  assign v_bit = QmWidth'(op[StageV].step) << (Llrs - 1);
  assign llr_bit = QmWidth'(op[StageLlr].step) << (Llrs - 1);
  assign step = op[StageV].valid && v_bit < op[StageV].bits;

  // level A_k * 2^10 of recursion step k = bit / 2, with A_k = 2^(Q/2 - k)
  assign level_step = op[StageV].step >> (2 - Llrs);
  assign level = (LevelWidth'(1) << (LevelShift + 32'(op[StageV].bits[QmWidth-1:1]))) >> level_step;

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    cplx16_t x;
    term_t   term;

    assign x = soft_q ? xs[l] : held_q.x[l][user_q];
    assign term = soft_q ?
        '{inv_bias: held_q.terms[l][user_q].inv_bias, sinr: element_sinr[l]}
        : held_q.terms[l][user_q];

    lup_llr_lane #(
      .LevelWidth (LevelWidth),
      .LoadStages (LoadStages),
      .BitIdxWidth(StepWidth),
      .Llrs       (Llrs)
    ) u_lane (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .x_i         (x),
      .term_i      (term),
      .modulation_i(modulation),
      .load_i      (load),
      .step_i      (step),
      .bit_i       (op[StageV].step),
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
        for (int i = 0; i < Llrs; i++) begin
          llr_events += EventWidth'(sat_llr[l][i]);
        end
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
      if (op[StageLlr].valid && llr_bit < op[StageLlr].bits) begin
        op_q[StageLlr+1].count <= op[StageLlr].count + CountWidth'(llr_events);
      end
    end
  end

  // output queue
  op_t done_op;
  op_t push_op;
  logic chunk_push;
  logic push;
  bit_bytes_t [Llrs-1:0] llr_masked;
  logic word_write;
  word_t wr_word;
  logic [WordIdxWidth-1:0] wr_word_idx;

  // With two LLRs a cycle the next chunk's first word follows a chunk's last
  // word at once, so the header enters the queue with that last word to move
  // the data slot on in time.
  assign done_op = op[Stages];
  assign push_op = op[StagePush];
  assign chunk_push = push_op.valid && push_op.last;
  assign push = chunk_push || push_op.token;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      for (int i = 0; i < Llrs; i++) begin
        llr_masked[i][l] = op[StageLlr].lane_mask[l] ? llr[l][i] : '0;
      end
    end
  end

  // chunk words, written as the lanes produce them
  if (Llrs == 1) begin : g_word_serial
    bit_bytes_t llr_even_q;

    always_ff @(posedge clk_i) begin
      if (op[StageLlr].valid && !op[StageLlr].step[0]) begin
        llr_even_q <= llr_masked[0];
      end
    end

    assign word_write = op[StageLlr].valid && op[StageLlr].step[0] && llr_bit < op[StageLlr].bits;
    assign wr_word = {llr_masked[0], llr_even_q};
    assign wr_word_idx = WordIdxWidth'(op[StageLlr].step >> 1);
  end else begin : g_word_pair
    assign word_write = op[StageLlr].valid && llr_bit < op[StageLlr].bits;
    assign wr_word = {llr_masked[1], llr_masked[0]};
    assign wr_word_idx = WordIdxWidth'(op[StageLlr].step);
  end

  lup_llr_queue #(
    .Cfg       (Cfg),
    .ChunkWords(ChunkWords)
  ) u_queue (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .push_i          (push),
    .push_eoj_i      (push_op.token),
    .push_slot_i     (push_op.token ? push_op.token_slot : push_op.slot),
    .push_group_i    (push_op.group),
    .push_symbol_i   (push_op.symbol),
    .push_user_i     (push_op.user),
    .push_nbytes_i   (push_op.nbytes),
    .push_bits_i     (push_op.bits),
    .word_write_i    (word_write),
    .word_idx_i      (wr_word_idx),
    .word_i          (wr_word),
    .chunk_valid_o   (chunk_valid_o),
    .chunk_ready_i   (chunk_ready_i),
    .chunk_o         (chunk_o),
    .credit_valid_o  (credit_valid_o),
    .credit_entries_o(credit_entries_o)
  );

  logic unused_walk;
  assign unused_walk = ^{done_op, push_op};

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
  tokens_never_overflow_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    arrive_eoj |-> token_in_ready)
  else $error("lup_llr: more end-of-job tokens pending than job slots allow");

  blocked_bounded_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    blocked_q <= token_count)
  else $error("lup_llr: more blocked tokens than tokens");

  walk_after_walk_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    start |-> !walk_q || walk_end)
  else $error("lup_llr: walk of a frame started before the last walk ended");

  sums_copied_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_i.done |=> !in_i.done [* PicDelay])
  else $error("lup_llr: next frame's sums arrived before the last ones were copied");

  // verilog_format: on

  // Each beat of lup_pic is due at a fixed cycle after the done of a
  // soft-input frame, and no beat comes at any other cycle.
`ifndef SYNTHESIS
  localparam int unsigned DueWidth = PicOutOffset + (Users - 1) * Steps;

  logic [DueWidth-1:0] beat_due_q;
  logic [DueWidth-1:0] beat_pattern;
  logic soft_done;

  assign soft_done = in_i.done && in_i.tag.soft_input;

  always_comb begin
    beat_pattern = '0;
    for (int u = 0; u < Users; u++) begin
      if (UserCntWidth'(u) < ctx_users) begin
        beat_pattern[PicOutOffset+u*Steps-1] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_due_q <= '0;
    end else begin
      beat_due_q <= (beat_due_q >> 1) | (soft_done ? beat_pattern : '0);
    end
  end

  for (genvar u = 0; u < Users; u++) begin : g_beat_assert
    // verilog_format: off
    beat_on_time_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      soft_done && UserCntWidth'(u) < ctx_users |-> ##(PicOutOffset + u * Steps)
        pic_i.valid && pic_i.user == UserIdxWidth'(u))
    else $error("lup_llr: beat of user %0d missing or wrong", u);
    // verilog_format: on
  end

  // verilog_format: off
  beat_expected_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    pic_i.valid |-> beat_due_q[0])
  else $error("lup_llr: beat of lup_pic that no soft-input frame is due");
  // verilog_format: on
`endif

  // verilog_format: off
  beat_slot_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    pic_i.valid |-> pic_i.slot == (beat_early ? in_i.tag.slot : slot_q))
  else $error("lup_llr: beat of slot %0d for a frame of another slot", pic_i.slot);
  // verilog_format: on

  // verilog_format: off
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
    !(push_op.valid && push_op.last && push_op.token))
  else $error("lup_llr: chunk and token completed in one cycle");
  // verilog_format: on

endmodule
