module lup_ipu
  import lup_pkg::*;
  import lup_ipu_pkg::*;
#(
  parameter cfg_t Cfg = CfgFr2
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic        [Slots-1:0] kill_i,
  input  lane_beat_t              lane_i,
  input  bpu_out_t    [ Bpus-1:0] bpu_i,
  output logic        [ Bpus-1:0] w_free_o,
  output bpu_halves_t [ Bpus-1:0] half_ready_o,
  output ipu_out_t                out_o,
  output ipu_soft_t               soft_o,
  output logic        [Slots-1:0] busy_o
);

  localparam int unsigned RowWidth = $bits(user_vec_t);
  localparam logic [AntIdxWidth-1:0] LastRow = AntIdxWidth'(Antennas - 1);
  localparam int unsigned Couplings = Users * (Users - 1);

  typedef enum logic [1:0] {
    HalfFree    = 2'd0,
    HalfFilling = 2'd1,
    HalfReady   = 2'd2,
    HalfInUse   = 2'd3
  } half_state_e;

  typedef struct packed {
    half_state_e state;
    slot_t       slot;
    group_t      group;
    set_t        set;
  } half_t;

  // soft-input terms of a half, without the unused diagonal of T
  typedef struct packed {
    t_entry_t [Couplings-1:0]             t;
    logic [Users-1:0][NoiseTermWidth-1:0] n;
  } soft_store_t;

  function automatic int unsigned coupling(int unsigned user, int unsigned other);
    return user * (Users - 1) + (other < user ? other : other - 1);
  endfunction

  function automatic soft_store_t soft_pack(soft_terms_t terms);
    soft_store_t store;
    for (int u = 0; u < Users; u++) begin
      for (int j = 0; j < Users; j++) begin
        if (j != u) begin
          store.t[coupling(u, j)] = terms.t[u][j];
        end
      end
    end
    store.n = terms.n;
    return store;
  endfunction

  function automatic soft_terms_t soft_unpack(soft_store_t store);
    soft_terms_t terms;
    terms = '0;
    for (int u = 0; u < Users; u++) begin
      for (int j = 0; j < Users; j++) begin
        if (j != u) begin
          terms.t[u][j] = store.t[coupling(u, j)];
        end
      end
    end
    terms.n = store.n;
    return terms;
  endfunction

  // half state
  half_t [Bpus-1:0][Halves-1:0] half_q;
  user_terms_t [Bpus-1:0][Halves-1:0] half_terms_q;
  soft_store_t [Bpus-1:0][Halves-1:0] half_soft_q;
  logic [Bpus-1:0] fill_half_q;
  logic [Bpus-1:0][AntIdxWidth-1:0] fill_row_q;

  // stage 0: registered lane input and sample index
  lane_beat_t in_q;
  logic [AntIdxWidth-1:0] row_q;
  logic [AntIdxWidth-1:0] row;
  logic y_frame;
  logic [Bpus-1:0] needed;
  logic [Bpus-1:0][Halves-1:0] match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_q  <= '0;
      row_q <= '0;
    end else begin
      in_q <= lane_i;
      if (in_q.valid) begin
        row_q <= in_q.sof ? AntIdxWidth'(1) : row_q + 1'b1;
      end
    end
  end

  assign row     = in_q.sof ? '0 : row_q;
  assign y_frame = in_q.valid && in_q.tag.kind == FrameY;
  assign needed  = units_needed(in_q.tag.stride15, in_q.tag.pair, in_q.tag.lane_mask);

  always_comb begin
    for (int k = 0; k < Bpus; k++) begin
      for (int h = 0; h < Halves; h++) begin
        match[k][h] = y_frame && needed[k] &&
                      (half_q[k][h].state == HalfReady || half_q[k][h].state == HalfInUse) &&
                      half_q[k][h].slot == in_q.tag.slot && half_q[k][h].group == in_q.tag.group &&
                      half_q[k][h].set == in_q.tag.set;
      end
    end
  end

  // the first row of a matrix claims a free half and is written into it in the same cycle
  logic [Bpus-1:0] filling;
  logic [Bpus-1:0] fill_half;
  logic [Bpus-1:0][AntIdxWidth-1:0] fill_row;

  always_comb begin
    for (int k = 0; k < Bpus; k++) begin
      filling[k] = half_q[k][0].state == HalfFilling || half_q[k][1].state == HalfFilling;
      if (filling[k]) begin
        fill_half[k] = fill_half_q[k];
        fill_row[k]  = fill_row_q[k];
      end else begin
        fill_half[k] = half_q[k][0].state != HalfFree;
        fill_row[k]  = '0;
      end
    end
  end

  // matrix halves, written by the basepoint units and read in step with the samples
  user_vec_t [Bpus-1:0][Halves-1:0] rdata;

  for (genvar k = 0; k < Bpus; k++) begin : g_unit
    for (genvar h = 0; h < Halves; h++) begin : g_half
      logic write;
      logic req;
      logic [AntIdxWidth-1:0] addr;
      logic [RowWidth-1:0] rdata_raw;

      assign write = bpu_i[k].row_valid && fill_half[k] == h;
      assign req   = write || match[k][h];
      assign addr  = write ? fill_row[k] : row;

      lup_ram_sp #(
        .Depth(Antennas),
        .Width(RowWidth)
      ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (req),
        .we_i   (write),
        .addr_i (addr),
        .wdata_i(bpu_i[k].row),
        .rdata_o(rdata_raw)
      );

      assign rdata[k][h] = user_vec_t'(rdata_raw);
    end
  end

  // half state machine
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_q      <= '0;
      fill_half_q <= '0;
      fill_row_q  <= '0;
    end else begin
      for (int k = 0; k < Bpus; k++) begin
        // first row claims a free half
        if (bpu_i[k].row_valid && !filling[k]) begin
          half_q[k][fill_half[k]].state <= HalfFilling;
          half_q[k][fill_half[k]].slot  <= bpu_i[k].slot;
          half_q[k][fill_half[k]].group <= bpu_i[k].group;
          half_q[k][fill_half[k]].set   <= bpu_i[k].set;
          fill_half_q[k]                <= fill_half[k];
        end
        if (bpu_i[k].row_valid) begin
          fill_row_q[k] <= fill_row[k] + 1'b1;
        end

        // terms close the half, or free it when the job was killed
        if (bpu_i[k].terms_valid && filling[k]) begin
          half_q[k][fill_half_q[k]].state <= kill_i[half_q[k][fill_half_q[k]].slot] ?
                                             HalfFree : HalfReady;
        end

        for (int h = 0; h < Halves; h++) begin
          if (match[k][h] && half_q[k][h].state == HalfReady) begin
            half_q[k][h].state <= HalfInUse;
          end
          if (match[k][h] && in_q.eof && in_q.tag.last) begin
            half_q[k][h].state <= HalfFree;
          end
          if (in_q.eoj && half_q[k][h].slot == in_q.eoj_slot &&
              (half_q[k][h].state == HalfReady || half_q[k][h].state == HalfInUse)) begin
            half_q[k][h].state <= HalfFree;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Bpus; k++) begin
      if (bpu_i[k].terms_valid) begin
        half_terms_q[k][fill_half_q[k]] <= bpu_i[k].terms;
        half_soft_q[k][fill_half_q[k]]  <= soft_pack(bpu_i[k].soft_terms);
      end
    end
  end

  // The slot status is registered and lags the halves by one cycle. A half is claimed only by a
  // row of a unit that shows the slot busy until its terms, so the slot never looks idle early.
  logic [Slots-1:0] busy;
  logic [Slots-1:0] busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      busy_q <= busy;
    end
  end

  assign busy_o = busy_q;

  always_comb begin
    busy = '0;
    for (int k = 0; k < Bpus; k++) begin
      w_free_o[k] = half_q[k][0].state == HalfFree || half_q[k][1].state == HalfFree;
      for (int h = 0; h < Halves; h++) begin
        half_ready_o[k][h].valid = half_q[k][h].state == HalfReady ||
                                   half_q[k][h].state == HalfInUse;
        half_ready_o[k][h].slot = half_q[k][h].slot;
        half_ready_o[k][h].group = half_q[k][h].group;
        half_ready_o[k][h].set = half_q[k][h].set;
        if (half_q[k][h].state != HalfFree) begin
          busy[half_q[k][h].slot] = 1'b1;
        end
      end
    end
  end

  // stage 1: RAM data, frame configuration, the terms of the sample's user
  lane_beat_t s1_q;
  logic [AntIdxWidth-1:0] s1_row_q;
  logic [Bpus-1:0][Halves-1:0] s1_match_q;
  logic s1_stride15_q;
  logic s1_pair_q;
  frame_blend_t s1_blend_q;
  user_vec_t [Bpus-1:0] unit_row;
  term_t [Bpus-1:0] unit_term_s1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q          <= '0;
      s1_row_q      <= '0;
      s1_match_q    <= '0;
      s1_stride15_q <= 1'b0;
      s1_pair_q     <= 1'b0;
      s1_blend_q    <= '0;
    end else begin
      s1_q       <= in_q;
      s1_row_q   <= row;
      s1_match_q <= match;
      if (in_q.valid && in_q.sof) begin
        s1_stride15_q <= in_q.tag.stride15;
        s1_pair_q     <= in_q.tag.pair;
        s1_blend_q    <= lane_blend(in_q.tag.stride15, in_q.tag.lane_mask);
      end
    end
  end

  // The matched half never takes a write, so its terms are read a cycle ahead of the rows.
  always_ff @(posedge clk_i) begin
    if (in_q.valid) begin
      for (int k = 0; k < Bpus; k++) begin
        unit_term_s1_q[k] <= half_terms_q[k][match[k][1]][UserIdxWidth'(row)];
      end
    end
  end

  always_comb begin
    for (int k = 0; k < Bpus; k++) begin
      unit_row[k] = s1_match_q[k][1] ? rdata[k][1] : rdata[k][0];
    end
  end

  // stages 2 and 3: the sample's beat beside the lane datapath
  lane_beat_t s2_q;
  lane_beat_t s3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_q <= '0;
      s3_q <= '0;
    end else begin
      s2_q <= s1_q;
      s3_q <= s2_q;
    end
  end

  // terms: one user per cycle during the first samples of the frame
  logic term_valid_s2_q;
  logic [UserIdxWidth-1:0] term_user_s2_q;
  logic term_valid_s3_q;
  logic [UserIdxWidth-1:0] term_user_s3_q;
  logic term_valid_s4_q;
  logic [UserIdxWidth-1:0] term_user_s4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_valid_s2_q <= 1'b0;
      term_user_s2_q  <= '0;
      term_valid_s3_q <= 1'b0;
      term_user_s3_q  <= '0;
      term_valid_s4_q <= 1'b0;
      term_user_s4_q  <= '0;
    end else begin
      term_valid_s2_q <= s1_q.valid && s1_q.tag.kind == FrameY && s1_row_q < AntIdxWidth'(Users);
      term_user_s2_q  <= UserIdxWidth'(s1_row_q);
      term_valid_s3_q <= term_valid_s2_q;
      term_user_s3_q  <= term_user_s2_q;
      term_valid_s4_q <= term_valid_s3_q;
      term_user_s4_q  <= term_user_s3_q;
    end
  end

  // stage 4: control and samples of the output beat
  typedef struct packed {
    logic       valid;
    logic       sof;
    logic       eof;
    frame_tag_t tag;
    logic       eoj;
    slot_t      eoj_slot;
  } ctl_t;

  ctl_t out_ctl_q;
  lane_vec_t out_y_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_ctl_q.valid    <= 1'b0;
      out_ctl_q.sof      <= 1'b0;
      out_ctl_q.eof      <= 1'b0;
      out_ctl_q.tag      <= '0;
      out_ctl_q.eoj      <= 1'b0;
      out_ctl_q.eoj_slot <= '0;
    end else begin
      out_ctl_q.valid    <= s3_q.valid && s3_q.tag.kind == FrameY;
      out_ctl_q.sof      <= s3_q.sof;
      out_ctl_q.eof      <= s3_q.eof;
      out_ctl_q.tag      <= s3_q.tag;
      out_ctl_q.eoj      <= s3_q.eoj;
      out_ctl_q.eoj_slot <= s3_q.eoj_slot;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_q.valid) begin
      out_y_q <= s3_q.data;
    end
  end

  user_vec_t [Lanes-1:0] lane_w;
  lane_terms_t lane_terms;

  lup_ipu_lane u_lane (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .s1_valid_i     (s1_q.valid),
    .s1_stride15_i  (s1_stride15_q),
    .s1_pair_i      (s1_pair_q),
    .s1_blend_i     (s1_blend_q),
    .s1_rows_i      (unit_row),
    .s1_terms_i     (unit_term_s1_q),
    .s2_valid_i     (s2_q.valid),
    .s3_valid_i     (s3_q.valid),
    .s3_eof_i       (s3_q.eof),
    .s3_lane_mask_i (s3_q.tag.lane_mask),
    .s4_term_valid_i(term_valid_s4_q),
    .s4_term_user_i (term_user_s4_q),
    .s4_lane_mask_i (out_ctl_q.tag.lane_mask),
    .w_o            (lane_w),
    .terms_o        (lane_terms)
  );

  // soft-input view of each Y frame: the halves it read and every lane's blend, taken at its last
  // sample and shown with its eof at the output
  logic frame_pending_q;
  logic [Bpus-1:0] frame_used_q;
  logic [Bpus-1:0] frame_half_q;
  lane_interp_t [Lanes-1:0] frame_interp_q;
  logic soft_valid_q;
  frame_tag_t soft_tag_q;
  logic [Bpus-1:0] soft_used_q;
  logic [Bpus-1:0] soft_half_q;
  lane_interp_t [Lanes-1:0] soft_interp_q;
  logic frame_end;
  logic soft_end;

  assign frame_end = y_frame && in_q.eof;
  assign soft_end  = s3_q.valid && s3_q.eof && s3_q.tag.kind == FrameY;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_pending_q <= 1'b0;
      soft_valid_q    <= 1'b0;
      soft_used_q     <= '0;
    end else begin
      if (frame_end) begin
        frame_pending_q <= 1'b1;
      end else if (soft_end) begin
        frame_pending_q <= 1'b0;
      end
      soft_valid_q <= soft_end;
      if (soft_end) begin
        soft_used_q <= frame_used_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (frame_end) begin
      for (int k = 0; k < Bpus; k++) begin
        frame_used_q[k] <= |match[k];
        frame_half_q[k] <= match[k][1];
      end
      frame_interp_q <= lane_interp(in_q.tag.stride15, in_q.tag.pair, in_q.tag.lane_mask);
    end
    if (soft_end) begin
      soft_tag_q    <= s3_q.tag;
      soft_half_q   <= frame_half_q;
      soft_interp_q <= frame_interp_q;
    end
  end

  // A released half keeps its soft terms for at least the 64 rows of its next build, so they are
  // read at the output without a copy.
  always_comb begin
    soft_o        = '0;
    soft_o.valid  = soft_valid_q;
    soft_o.tag    = soft_tag_q;
    soft_o.interp = soft_interp_q;
    for (int k = 0; k < Bpus; k++) begin
      if (soft_used_q[k]) begin
        soft_o.terms[k] = soft_unpack(half_soft_q[k][soft_half_q[k]]);
      end
    end
  end

  assign out_o.valid    = out_ctl_q.valid;
  assign out_o.sof      = out_ctl_q.valid && out_ctl_q.sof;
  assign out_o.eof      = out_ctl_q.valid && out_ctl_q.eof;
  assign out_o.tag      = out_ctl_q.tag;
  assign out_o.y        = out_y_q;
  assign out_o.w        = lane_w;
  assign out_o.terms    = lane_terms;
  assign out_o.eoj      = out_ctl_q.eoj;
  assign out_o.eoj_slot = out_ctl_q.eoj_slot;

  // assertions
  // verilog_format: off
  for (genvar k = 0; k < Bpus; k++) begin : g_check
    one_half_matched_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      y_frame && needed[k] |-> $onehot(match[k]))
    else $error("lup_ipu: Y frame without exactly one matching half of unit %0d", k);

    fill_into_free_half_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      bpu_i[k].row_valid && !(half_q[k][0].state == HalfFilling ||
                              half_q[k][1].state == HalfFilling) |->
      half_q[k][0].state == HalfFree || half_q[k][1].state == HalfFree)
    else $error("lup_ipu: unit %0d wrote a row without a free half", k);

    terms_close_full_half_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      bpu_i[k].terms_valid |-> (half_q[k][0].state == HalfFilling ||
                                half_q[k][1].state == HalfFilling) && fill_row_q[k] == '0)
    else $error("lup_ipu: unit %0d closed a half without 64 rows", k);

    for (genvar h = 0; h < Halves; h++) begin : g_half_check
      free_left_by_fill_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        half_q[k][h].state == HalfFree |=> half_q[k][h].state inside {HalfFree, HalfFilling})
      else $error("lup_ipu: half left free other than by filling");

      filling_left_by_terms_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        half_q[k][h].state == HalfFilling |=>
        half_q[k][h].state inside {HalfFilling, HalfReady, HalfFree})
      else $error("lup_ipu: half left filling other than by its terms");

      in_use_left_by_release_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        half_q[k][h].state == HalfInUse |=> half_q[k][h].state inside {HalfInUse, HalfFree})
      else $error("lup_ipu: half left in use other than by release");
    end
  end

  for (genvar k = 0; k < Bpus; k++) begin : g_soft_check
    soft_terms_held_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      bpu_i[k].terms_valid && frame_pending_q && frame_used_q[k] |->
      fill_half_q[k] != frame_half_q[k])
    else $error("lup_ipu: unit %0d overwrote soft terms before the frame's soft output", k);

    for (genvar h = 0; h < Halves; h++) begin : g_busy_check
      busy_after_half_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        half_q[k][h].state != HalfFree |=> busy_o[$past(half_q[k][h].slot)])
      else $error("lup_ipu: slot of a held half of unit %0d not shown busy", k);
    end
  end

  soft_with_eof_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) soft_o.valid == out_o.eof)
  else $error("lup_ipu: soft output without the eof of a Y frame");

  frame_length_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_q.valid && in_q.eof |-> row == LastRow)
  else $error("lup_ipu: frame not 64 samples long");

  // H frames of a build with a matrix port never take the lane path
  if (Cfg.matrix_port) begin : g_matrix_port_check
    y_frames_only_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lane_i.valid |-> lane_i.tag.kind == FrameY)
    else $error("lup_ipu: H frame on the lane path of a build with a matrix port");
  end
  // verilog_format: on

endmodule
