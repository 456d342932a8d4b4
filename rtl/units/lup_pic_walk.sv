module lup_pic_walk
  import lup_pkg::*;
#(
  parameter cfg_t Cfg = CfgFr2
) (
  input  logic                                                                   clk_i,
  input  logic                                                                   rst_ni,
  input  job_ctx_array_t                                                         job_ctx_i,
  input  prior_beat_t                                                            prior_i,
  input  ipu_soft_t                                                              soft_i,
  input  logic                                                                   eq_done_i,
  input  frame_tag_t                                                             eq_tag_i,
  output logic                                                                   map_valid_o,
  output logic           [     QmWidth-1:0]                                      map_bits_o,
  output logic           [       Lanes-1:0][     SymbolBits-1:0][PriorWidth-1:0] map_prior_o,
  output logic                                                                   write_valid_o,
  output logic                                                                   write_bank_o,
  output logic           [UserIdxWidth-1:0]                                      write_user_o,
  output logic                                                                   step_valid_o,
  output logic                                                                   step_first_o,
  output logic                                                                   step_last_o,
  output logic           [UserIdxWidth-1:0]                                      step_user_o,
  output logic           [UserCntWidth-1:0]                                      step_users_o,
  output logic           [UserIdxWidth-1:0]                                      step_group_o,
  output logic                                                                   step_bank_o,
  output lane_mask_t                                                             lane_valid_o,
  output lane_interp_t   [       Lanes-1:0]                                      interp_o,
  output t_entry_t       [        Bpus-1:0][Users/WalkSteps-1:0]                 unit_t_o,
  output logic           [        Bpus-1:0][ NoiseTermWidth-1:0]                 unit_n_o,
  output logic                                                                   beat_valid_o,
  output slot_t                                                                  beat_slot_o,
  output logic           [UserIdxWidth-1:0]                                      beat_user_o
);

  localparam int unsigned GroupSize = Users / WalkSteps;
  localparam int unsigned TreeDepth = $clog2(GroupSize);
  localparam int unsigned Couplings = Users * (Users - 1);
  localparam int unsigned GroupIdxWidth = $clog2(WalkSteps);
  localparam int unsigned SeqWidth = 2;
  localparam int unsigned MapperLatency = 14;
  localparam int unsigned LaneLatency = 10 + TreeDepth;
  localparam int unsigned StartDelay = PicOutOffset - WalkSteps - LaneLatency;
  // The 16-layer build holds its prior bytes back, so that a frame's first symbols land after
  // the walk of the soft frame two before it has read that bank, and its last ones still in
  // time for its own walk.
  localparam int unsigned PriorDelay = Users > 8 ? 1 : 0;
  localparam int unsigned PosWidth = QmWidth;

  typedef logic [SeqWidth-1:0] seq_t;
  typedef logic [UserIdxWidth-1:0] user_idx_t;
  typedef logic [UserCntWidth-1:0] user_cnt_t;
  typedef logic [WalkSteps > 1 ? GroupIdxWidth-1 : 0:0] group_idx_t;

  // soft-input terms of one basepoint unit, without the unused diagonal of T
  typedef struct packed {
    t_entry_t [Couplings-1:0]             t;
    logic [Users-1:0][NoiseTermWidth-1:0] n;
  } unit_store_t;

  typedef struct packed {
    user_idx_t user;
    seq_t      seq;
  } symbol_tag_t;

  typedef struct packed {
    seq_t      seq;
    slot_t     slot;
    user_cnt_t users;
  } start_t;

  typedef struct packed {
    slot_t     slot;
    user_idx_t user;
  } beat_tag_t;

  function automatic int unsigned coupling(int unsigned user, int unsigned other);
    return user * (Users - 1) + (other < user ? other : other - 1);
  endfunction

  // prior bytes, held back in the 16-layer build
  logic prior_valid;
  prior_beat_t prior;

  lup_delay #(
    .Depth (PriorDelay),
    .data_t(prior_beat_t)
  ) u_prior_delay (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(prior_i.valid),
    .data_i (prior_i),
    .valid_o(prior_valid),
    .data_o (prior)
  );

  // gather of each user's bytes
  logic gather_active_q;
  slot_t gather_slot_q;
  user_idx_t gather_user_q;
  logic [PosWidth-1:0] gather_pos_q;
  seq_t write_seq_q;
  logic gather_start;
  logic gather_take;
  logic gather_user_end;
  logic gather_active_next;
  slot_t gather_slot;
  user_idx_t gather_user;
  logic [PosWidth-1:0] gather_pos;
  logic [QmWidth-1:0] gather_bits;
  logic [QmWidth-1:0] first_bits;
  logic [QmWidth-1:0] next_bits;
  logic first_last;
  logic next_last;
  seq_t gather_seq;

  assign gather_start = prior_valid && prior.sof && prior.soft_input;
  assign gather_slot = gather_start ? prior.slot : gather_slot_q;
  assign gather_user = gather_start ? '0 : gather_user_q;
  assign gather_pos = gather_start ? '0 : gather_pos_q;
  assign gather_seq = gather_start ? write_seq_q + 1'b1 : write_seq_q;
  assign gather_take = prior_valid && (gather_start || (gather_active_q && !prior.sof));

  // The look-ups are made for a new frame and for the running one, and the start selects
  // between them afterwards, to keep it off the path through the job contexts.
  assign first_bits = job_ctx_i[prior.slot].qm[0];
  assign next_bits = job_ctx_i[gather_slot_q].qm[gather_user_q];
  assign first_last = user_cnt_t'(1) >= job_ctx_i[prior.slot].users;
  assign next_last = user_cnt_t'(gather_user_q) + 1'b1 >= job_ctx_i[gather_slot_q].users;
  assign gather_bits = gather_start ? first_bits : next_bits;
  assign gather_user_end = gather_take && (gather_start ?
      PosWidth'(PriorBytesPerCycle) >= first_bits :
      gather_pos_q + PosWidth'(PriorBytesPerCycle) >= next_bits);

  always_comb begin
    gather_active_next = gather_active_q;
    if (prior_valid && prior.sof) begin
      gather_active_next = gather_start;
    end
    if (gather_user_end && (gather_start ? first_last : next_last)) begin
      gather_active_next = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_active_q <= 1'b0;
      gather_slot_q   <= '0;
      gather_user_q   <= '0;
      gather_pos_q    <= '0;
      write_seq_q     <= '0;
    end else begin
      gather_active_q <= gather_active_next;
      gather_slot_q   <= gather_slot;
      if (gather_start) begin
        write_seq_q <= write_seq_q + 1'b1;
      end
      if (gather_take) begin
        gather_user_q <= gather_user_end ? gather_user + 1'b1 : gather_user;
        gather_pos_q  <= gather_user_end ? '0 : gather_pos + PosWidth'(PriorBytesPerCycle);
      end
    end
  end

  // a user's bytes of each lane, handed to the mappers the cycle after the last
  logic [Lanes-1:0][SymbolBits-1:0][PriorWidth-1:0] gather_bytes_q;
  logic map_valid_q;
  logic [QmWidth-1:0] map_bits_q;
  symbol_tag_t map_tag_q;

  always_ff @(posedge clk_i) begin
    if (gather_take) begin
      for (int l = 0; l < Lanes; l++) begin
        for (int q = 0; q < SymbolBits; q++) begin
          for (int p = 0; p < PriorBytesPerCycle; p++) begin
            if (gather_pos + PosWidth'(p) == PosWidth'(q)) begin
              gather_bytes_q[l][q] <= prior.bytes[l][p];
            end
          end
        end
      end
    end
    if (gather_user_end) begin
      map_bits_q     <= gather_bits;
      map_tag_q.user <= gather_user;
      map_tag_q.seq  <= gather_seq;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_valid_q <= 1'b0;
    end else begin
      map_valid_q <= gather_user_end;
    end
  end

  // user and frame of each soft symbol, in step with the mappers
  logic write_valid;
  symbol_tag_t write_tag;

  lup_delay #(
    .Depth (MapperLatency),
    .data_t(symbol_tag_t)
  ) u_symbol_tag (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(map_valid_q),
    .data_i (map_tag_q),
    .valid_o(write_valid),
    .data_o (write_tag)
  );

  // soft-input terms of two frames, taken at the interpolator's end of frame
  unit_store_t [1:0][Bpus-1:0] store_q;
  lane_interp_t [1:0][Lanes-1:0] interp_q;
  lane_mask_t [1:0] mask_q;
  seq_t capture_seq_q;
  logic capture;
  seq_t capture_seq;

  assign capture     = soft_i.valid && soft_i.tag.soft_input;
  assign capture_seq = capture_seq_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_seq_q <= '0;
    end else if (capture) begin
      capture_seq_q <= capture_seq;
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture) begin
      interp_q[capture_seq[0]] <= soft_i.interp;
      mask_q[capture_seq[0]]   <= soft_i.tag.lane_mask;
      for (int k = 0; k < Bpus; k++) begin
        store_q[capture_seq[0]][k].n <= soft_i.terms[k].n;
        for (int u = 0; u < Users; u++) begin
          for (int j = 0; j < Users; j++) begin
            if (j != u) begin
              store_q[capture_seq[0]][k].t[coupling(u, j)] <= soft_i.terms[k].t[u][j];
            end
          end
        end
      end
    end
  end

  // walk start, a fixed time after the equalizer's done
  logic   done;
  seq_t   walk_seq_q;
  start_t done_info;
  logic   start_valid;
  start_t start;

  assign done            = eq_done_i && eq_tag_i.soft_input;
  assign done_info.seq   = walk_seq_q + 1'b1;
  assign done_info.slot  = eq_tag_i.slot;
  assign done_info.users = job_ctx_i[eq_tag_i.slot].users;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_seq_q <= '0;
    end else if (done) begin
      walk_seq_q <= done_info.seq;
    end
  end

  lup_delay #(
    .Depth (StartDelay - 1),
    .data_t(start_t)
  ) u_start (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(done),
    .data_i (done_info),
    .valid_o(start_valid),
    .data_o (start)
  );

  // walk: one group of a user's row a cycle, WalkSteps groups a user
  logic walk_valid_q;
  user_idx_t walk_user_q;
  group_idx_t walk_group_q;
  user_cnt_t walk_users_q;
  seq_t walk_frame_q;
  slot_t walk_slot_q;
  logic walk_row_end;
  logic walk_end;

  assign walk_row_end = 32'(walk_group_q) == WalkSteps - 1;
  assign walk_end     = walk_row_end && user_cnt_t'(walk_user_q) + 1'b1 >= walk_users_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_valid_q <= 1'b0;
      walk_user_q  <= '0;
      walk_group_q <= '0;
      walk_users_q <= '0;
      walk_frame_q <= '0;
      walk_slot_q  <= '0;
    end else if (start_valid) begin
      walk_valid_q <= 1'b1;
      walk_user_q  <= '0;
      walk_group_q <= '0;
      walk_users_q <= start.users;
      walk_frame_q <= start.seq;
      walk_slot_q  <= start.slot;
    end else if (walk_valid_q) begin
      walk_group_q <= walk_group_q + 1'b1;
      if (walk_row_end) begin
        walk_group_q <= '0;
        walk_user_q  <= walk_user_q + 1'b1;
      end
      if (walk_end) begin
        walk_valid_q <= 1'b0;
      end
    end
  end

  // stage 1: the group's entries of every unit, and each lane's blend
  logic step_valid_q;
  logic step_first_q;
  logic step_last_q;
  user_idx_t step_user_q;
  user_cnt_t step_users_q;
  group_idx_t step_group_q;
  seq_t step_frame_q;
  slot_t step_slot_q;
  t_entry_t [Bpus-1:0][GroupSize-1:0] unit_t_q;
  logic [Bpus-1:0][NoiseTermWidth-1:0] unit_n_q;
  lane_interp_t [Lanes-1:0] lane_interp_q;
  lane_mask_t lane_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_q <= 1'b0;
    end else begin
      step_valid_q <= walk_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_valid_q) begin
      step_first_q  <= walk_group_q == '0;
      step_last_q   <= walk_row_end;
      step_user_q   <= walk_user_q;
      step_users_q  <= walk_users_q;
      step_group_q  <= walk_group_q;
      step_frame_q  <= walk_frame_q;
      step_slot_q   <= walk_slot_q;
      lane_interp_q <= interp_q[walk_frame_q[0]];
      lane_valid_q  <= mask_q[walk_frame_q[0]];
      for (int k = 0; k < Bpus; k++) begin
        unit_n_q[k] <= store_q[walk_frame_q[0]][k].n[walk_user_q];
        for (int i = 0; i < GroupSize; i++) begin
          unit_t_q[k][i] <= '0;
          for (int u = 0; u < Users; u++) begin
            for (int g = 0; g < WalkSteps; g++) begin
              if (g * GroupSize + i != u && user_idx_t'(u) == walk_user_q &&
                  group_idx_t'(g) == walk_group_q) begin
                unit_t_q[k][i] <= store_q[walk_frame_q[0]][k].t[coupling(u, g*GroupSize+i)];
              end
            end
          end
        end
      end
    end
  end

  // to the lanes
  assign map_valid_o   = map_valid_q;
  assign map_bits_o    = map_bits_q;
  assign map_prior_o   = gather_bytes_q;
  assign write_valid_o = write_valid;
  assign write_bank_o  = write_tag.seq[0];
  assign write_user_o  = write_tag.user;
  assign step_valid_o  = step_valid_q;
  assign step_first_o  = step_first_q;
  assign step_last_o   = step_last_q;
  assign step_user_o   = step_user_q;
  assign step_users_o  = step_users_q;
  assign step_group_o  = UserIdxWidth'(step_group_q);
  assign step_bank_o   = step_frame_q[0];
  assign lane_valid_o  = lane_valid_q;
  assign interp_o      = lane_interp_q;
  assign unit_t_o      = unit_t_q;
  assign unit_n_o      = unit_n_q;

  // slot and user of each beat
  logic beat_valid;
  beat_tag_t beat_tag;
  beat_tag_t step_tag;

  assign step_tag.slot = step_slot_q;
  assign step_tag.user = step_user_q;

  lup_delay #(
    .Depth (LaneLatency),
    .data_t(beat_tag_t)
  ) u_beat_tag (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(step_valid_q && step_last_q),
    .data_i (step_tag),
    .valid_o(beat_valid),
    .data_o (beat_tag)
  );

  assign beat_valid_o = beat_valid;
  assign beat_slot_o  = beat_tag.slot;
  assign beat_user_o  = beat_tag.user;

  logic unused_inputs;
  assign unused_inputs = ^{Cfg, prior.valid, prior.eof, eq_tag_i};

  // assertions
`ifndef SYNTHESIS
  // frame of the last write of every symbol, and of each term bank's capture
  logic [1:0][Users-1:0] written_valid_q;
  seq_t [1:0][Users-1:0] written_seq_q;
  logic [1:0] captured_valid_q;
  frame_tag_t [1:0] captured_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_valid_q  <= '0;
      written_seq_q    <= '0;
      captured_valid_q <= '0;
      captured_tag_q   <= '0;
    end else begin
      if (write_valid) begin
        written_valid_q[write_tag.seq[0]][write_tag.user] <= 1'b1;
        written_seq_q[write_tag.seq[0]][write_tag.user]   <= write_tag.seq;
      end
      if (capture) begin
        captured_valid_q[capture_seq[0]] <= 1'b1;
        captured_tag_q[capture_seq[0]]   <= soft_i.tag;
      end
    end
  end

  // the lanes read the symbols of a group two stages behind stage 1
  logic [1:0] read_valid_q;
  user_idx_t [1:0] read_user_q;
  user_cnt_t [1:0] read_users_q;
  group_idx_t [1:0] read_group_q;
  seq_t [1:0] read_frame_q;
  logic [Users-1:0] read_needs;
  logic [Users-1:0] read_stale;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= '0;
    end else begin
      read_valid_q <= {read_valid_q[0], step_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    read_user_q  <= {read_user_q[0], step_user_q};
    read_users_q <= {read_users_q[0], step_users_q};
    read_group_q <= {read_group_q[0], step_group_q};
    read_frame_q <= {read_frame_q[0], step_frame_q};
  end

  always_comb begin
    for (int j = 0; j < Users; j++) begin
      read_needs[j] = read_valid_q[1] && 32'(j) / GroupSize == 32'(read_group_q[1]) &&
          user_idx_t'(j) != read_user_q[1] && user_cnt_t'(j) < read_users_q[1];
      read_stale[j] = !written_valid_q[read_frame_q[1][0]][j] ||
          written_seq_q[read_frame_q[1][0]][j] != read_frame_q[1];
    end
  end

  // verilog_format: off
  symbols_ready_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (read_needs & read_stale) == '0)
  else $error("lup_pic_walk: symbols %b of frame %0d read before they were written or after they were replaced",
              $sampled(read_needs & read_stale), $sampled(read_frame_q[1]));

  terms_ready_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    done |-> capture_seq_q == done_info.seq && captured_valid_q[done_info.seq[0]] &&
        captured_tag_q[done_info.seq[0]].slot == eq_tag_i.slot &&
        captured_tag_q[done_info.seq[0]].group == eq_tag_i.group &&
        captured_tag_q[done_info.seq[0]].index == eq_tag_i.index)
  else $error("lup_pic_walk: done of a soft-input frame without its terms");

  terms_kept_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    capture && walk_valid_q |-> walk_frame_q[0] != capture_seq[0])
  else $error("lup_pic_walk: terms of frame %0d replaced during its walk", walk_frame_q);

  terms_follow_priors_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    capture |-> write_seq_q == capture_seq || write_seq_q == capture_seq + 1'b1)
  else $error("lup_pic_walk: soft-input frame on the interpolator without its prior bytes");

  priors_fit_frame_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    prior_valid && prior.eof |-> !gather_active_next)
  else $error("lup_pic_walk: prior bytes of a frame missing at its end");

  walks_apart_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_valid |-> !walk_valid_q || walk_end)
  else $error("lup_pic_walk: walk started before the last one ended");

  start_in_time_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    done |-> ##(StartDelay) walk_valid_q && walk_user_q == '0 && walk_group_q == '0)
  else $error("lup_pic_walk: walk not started %0d cycles after the done", StartDelay);

  bits_known_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    gather_take |-> gather_bits inside {4'd2, 4'd4, 4'd6, 4'd8})
  else $error("lup_pic_walk: %0d bits per symbol", gather_bits);
  // verilog_format: on
`endif

endmodule
