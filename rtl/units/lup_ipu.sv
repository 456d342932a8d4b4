module lup_ipu
  import lup_pkg::*;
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

  localparam int unsigned Halves = 2;
  localparam int unsigned RowWidth = $bits(user_vec_t);
  localparam int unsigned WeightWidth = 11;
  localparam int unsigned WeightShift = 10;
  localparam int unsigned DiffWidth = SampleWidth + 1;
  localparam int unsigned ProdWidth = DiffWidth + WeightWidth;
  localparam int unsigned SplitBits = (DiffWidth + 1) / 2;
  localparam int unsigned LowWidth = SplitBits + WeightWidth;
  localparam int unsigned HighWidth = DiffWidth - SplitBits + WeightWidth;
  localparam int unsigned TermDiffWidth = SinrWidth + 1;
  localparam int unsigned TermProdWidth = TermDiffWidth + WeightWidth;
  localparam int unsigned TermSplitBits = (TermDiffWidth + 1) / 2;
  localparam int unsigned TermLowWidth = TermSplitBits + WeightWidth;
  localparam int unsigned TermHighWidth = TermDiffWidth - TermSplitBits + WeightWidth;
  localparam int unsigned ShortStride = 5;
  localparam int unsigned LongStride = 15;
  localparam logic [AntIdxWidth-1:0] LastRow = AntIdxWidth'(Antennas - 1);
  localparam int unsigned Couplings = Users * (Users - 1);

  typedef logic [WeightWidth-1:0] weight_t;
  typedef logic [BpuIdxWidth-1:0] unit_idx_t;

  // interpolation weights round(1024 n / S)
  localparam weight_t WeightShort[ShortStride] = '{11'd0, 11'd205, 11'd410, 11'd614, 11'd819};
  localparam weight_t WeightLong[LongStride] = '{
      11'd0,
      11'd68,
      11'd137,
      11'd205,
      11'd273,
      11'd341,
      11'd410,
      11'd478,
      11'd546,
      11'd614,
      11'd683,
      11'd751,
      11'd819,
      11'd887,
      11'd956
  };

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

  // Each lane blends a fixed pair of units with one of two fixed weights, so the weighting is a
  // product by a constant and the unit selection a choice between two constant indexes.
  typedef enum logic [1:0] {
    BlendNone  = 2'd0,
    BlendShort = 2'd1,
    BlendLong  = 2'd2
  } blend_e;

  typedef blend_e [Lanes-1:0] frame_blend_t;

  function automatic unit_idx_t short_lower(int unsigned lane);
    return (lane == Lanes - 1) ? unit_idx_t'(Bpus - 1) : unit_idx_t'(lane / ShortStride);
  endfunction

  function automatic unit_idx_t short_upper(int unsigned lane);
    return (lane == Lanes - 1) ? unit_idx_t'(Bpus - 1) : unit_idx_t'(lane / ShortStride + 1);
  endfunction

  // stride-15 unit pairs
  function automatic unit_idx_t pair_first(logic pair);
    return unit_idx_t'(pair_unit(pair, 1'b0));
  endfunction

  function automatic unit_idx_t pair_second(logic pair);
    return unit_idx_t'(pair_unit(pair, 1'b1));
  endfunction

  function automatic unit_idx_t long_lower(int unsigned lane, logic pair);
    return (lane == Lanes - 1) ? pair_second(pair) : pair_first(pair);
  endfunction

  function automatic frame_blend_t lane_blend(logic stride15, lane_mask_t lane_mask);
    frame_blend_t modes;
    for (int l = 0; l < Lanes; l++) begin
      modes[l] = BlendNone;
      if (l != 0 && l != Lanes - 1) begin
        if (stride15) begin
          if (lane_mask[Lanes-1]) begin
            modes[l] = BlendLong;
          end
        end else if (l % ShortStride != 0 && lane_mask[ShortStride*(l/ShortStride+1)]) begin
          modes[l] = BlendShort;
        end
      end
    end
    return modes;
  endfunction

  function automatic logic [Bpus-1:0] units_needed(logic stride15, logic pair,
                                                   lane_mask_t lane_mask);
    logic [Bpus-1:0] wanted;
    for (int k = 0; k < Bpus; k++) begin
      if (stride15) begin
        wanted[k] = (unit_idx_t'(k) == pair_first(pair) && lane_mask[0]) ||
            (unit_idx_t'(k) == pair_second(pair) && lane_mask[Lanes-1]);
      end else begin
        wanted[k] = lane_mask[ShortStride*k];
      end
    end
    return wanted;
  endfunction

  // units and weight that the lane's blend applies, the left unit alone where the weight is zero
  function automatic lane_interp_t [Lanes-1:0] lane_interp(logic stride15, logic pair,
                                                           lane_mask_t lane_mask);
    lane_interp_t [Lanes-1:0] interp;
    frame_blend_t modes;
    modes = lane_blend(stride15, lane_mask);
    for (int l = 0; l < Lanes; l++) begin
      interp[l] = '0;
      if (lane_mask[l]) begin
        interp[l].left  = stride15 ? long_lower(l, pair) : short_lower(l);
        interp[l].right = interp[l].left;
        case (modes[l])
          BlendShort: begin
            interp[l].right  = short_upper(l);
            interp[l].weight = WeightShort[l%ShortStride];
          end
          BlendLong: begin
            interp[l].right  = pair_second(pair);
            interp[l].weight = WeightLong[l%LongStride];
          end
          default: ;
        endcase
      end
    end
    return interp;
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

  // stage 2: basepoint difference of every lane
  typedef struct packed {
    logic signed [DiffWidth-1:0] re;
    logic signed [DiffWidth-1:0] im;
  } diff_t;

  // The weight multiplies the upper and the lower half of the difference apart, and the next
  // stage adds both parts to the base. The carry chains of this stage then span half the product.
  typedef struct packed {
    logic signed [HighWidth-1:0] high;
    logic [LowWidth-1:0] low;
  } parts_t;

  typedef struct packed {
    parts_t re;
    parts_t im;
  } prod_t;

  lane_beat_t s2_q;
  user_vec_t [Lanes-1:0] s2_base_q;
  diff_t [Lanes-1:0][Users-1:0] s2_diff_q;
  frame_blend_t s2_blend_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_q <= '0;
    end else begin
      s2_q <= s1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_q.valid) begin
      for (int l = 0; l < Lanes; l++) begin
        user_vec_t lower;
        user_vec_t upper;
        lower = s1_stride15_q ? unit_row[long_lower(l, s1_pair_q)] : unit_row[short_lower(l)];
        upper = s1_stride15_q ? unit_row[pair_second(s1_pair_q)] : unit_row[short_upper(l)];
        s2_blend_q[l] <= s1_blend_q[l];
        s2_base_q[l]  <= lower;
        for (int u = 0; u < Users; u++) begin
          s2_diff_q[l][u].re <= DiffWidth'(upper[u].re) - DiffWidth'(lower[u].re);
          s2_diff_q[l][u].im <= DiffWidth'(upper[u].im) - DiffWidth'(lower[u].im);
        end
      end
    end
  end

  // stage 3: weighted difference
  function automatic parts_t split(logic signed [DiffWidth-1:0] diff, weight_t weight);
    parts_t parts;
    parts.high = $signed(diff[DiffWidth-1:SplitBits]) * $signed({1'b0, weight});
    parts.low  = diff[SplitBits-1:0] * weight;
    return parts;
  endfunction

  function automatic parts_t weigh(logic signed [DiffWidth-1:0] diff, blend_e mode,
                                   int unsigned lane);
    case (mode)
      BlendShort: return split(diff, WeightShort[lane%ShortStride]);
      BlendLong: return split(diff, WeightLong[lane%LongStride]);
      default: return '0;
    endcase
  endfunction

  lane_beat_t s3_q;
  user_vec_t [Lanes-1:0] s3_base_q;
  prod_t [Lanes-1:0][Users-1:0] s3_prod_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_q <= '0;
    end else begin
      s3_q <= s2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_q.valid) begin
      s3_base_q <= s2_base_q;
      for (int l = 0; l < Lanes; l++) begin
        for (int u = 0; u < Users; u++) begin
          s3_prod_q[l][u].re <= weigh(s2_diff_q[l][u].re, s2_blend_q[l], l);
          s3_prod_q[l][u].im <= weigh(s2_diff_q[l][u].im, s2_blend_q[l], l);
        end
      end
    end
  end

  // stage 4: rounded interpolated row, invalid lanes masked
  function automatic logic signed [SampleWidth-1:0] blend(logic signed [SampleWidth-1:0] base,
                                                          parts_t prod);
    logic signed [ProdWidth+1:0] sum;
    sum = (ProdWidth + 2)'(base) * (2 ** WeightShift) +
          (ProdWidth + 2)'(prod.high) * (2 ** SplitBits) + (ProdWidth + 2)'(prod.low) +
          (ProdWidth + 2)'(2 ** (WeightShift - 1));
    return SampleWidth'(sum >>> WeightShift);
  endfunction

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
  user_vec_t [Lanes-1:0] out_w_q;
  lane_terms_t out_terms_q;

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
      for (int l = 0; l < Lanes; l++) begin
        for (int u = 0; u < Users; u++) begin
          if (s3_q.tag.lane_mask[l]) begin
            out_w_q[l][u].re <= blend(s3_base_q[l][u].re, s3_prod_q[l][u].re);
            out_w_q[l][u].im <= blend(s3_base_q[l][u].im, s3_prod_q[l][u].im);
          end else begin
            out_w_q[l][u] <= '0;
          end
        end
      end
    end
  end

  // terms: one user per cycle during the first samples of the frame
  typedef struct packed {
    logic signed [TermDiffWidth-1:0] inv_bias;
    logic signed [TermDiffWidth-1:0] sinr;
  } term_diff_t;

  typedef struct packed {
    logic signed [TermHighWidth-1:0] high;
    logic [TermLowWidth-1:0] low;
  } term_parts_t;

  typedef struct packed {
    term_parts_t inv_bias;
    term_parts_t sinr;
  } term_prod_t;

  logic term_valid_s2_q;
  logic [UserIdxWidth-1:0] term_user_s2_q;
  term_t [Lanes-1:0] term_base_s2_q;
  term_diff_t [Lanes-1:0] term_diff_s2_q;
  logic term_valid_s3_q;
  logic [UserIdxWidth-1:0] term_user_s3_q;
  term_t [Lanes-1:0] term_base_s3_q;
  term_prod_t [Lanes-1:0] term_prod_s3_q;
  lane_terms_t terms_work_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_valid_s2_q <= 1'b0;
      term_user_s2_q  <= '0;
      term_valid_s3_q <= 1'b0;
      term_user_s3_q  <= '0;
    end else begin
      term_valid_s2_q <= s1_q.valid && s1_q.tag.kind == FrameY && s1_row_q < AntIdxWidth'(Users);
      term_user_s2_q  <= UserIdxWidth'(s1_row_q);
      term_valid_s3_q <= term_valid_s2_q;
      term_user_s3_q  <= term_user_s2_q;
    end
  end

  function automatic term_parts_t split_term(logic signed [TermDiffWidth-1:0] diff,
                                             weight_t weight);
    term_parts_t parts;
    parts.high = $signed(diff[TermDiffWidth-1:TermSplitBits]) * $signed({1'b0, weight});
    parts.low  = diff[TermSplitBits-1:0] * weight;
    return parts;
  endfunction

  function automatic term_parts_t weigh_term(logic signed [TermDiffWidth-1:0] diff, blend_e mode,
                                             int unsigned lane);
    case (mode)
      BlendShort: return split_term(diff, WeightShort[lane%ShortStride]);
      BlendLong: return split_term(diff, WeightLong[lane%LongStride]);
      default: return '0;
    endcase
  endfunction

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < Lanes; l++) begin
      term_t lower;
      term_t upper;
      lower = s1_stride15_q ? unit_term_s1_q[long_lower(l, s1_pair_q)] :
          unit_term_s1_q[short_lower(l)];
      upper = s1_stride15_q ? unit_term_s1_q[pair_second(s1_pair_q)] :
          unit_term_s1_q[short_upper(l)];
      term_base_s2_q[l] <= lower;
      term_diff_s2_q[l].inv_bias <= TermDiffWidth'(upper.inv_bias) - TermDiffWidth'(lower.inv_bias);
      term_diff_s2_q[l].sinr <= TermDiffWidth'(upper.sinr) - TermDiffWidth'(lower.sinr);
      term_base_s3_q[l] <= term_base_s2_q[l];
      term_prod_s3_q[l].inv_bias <= weigh_term(term_diff_s2_q[l].inv_bias, s2_blend_q[l], l);
      term_prod_s3_q[l].sinr <= weigh_term(term_diff_s2_q[l].sinr, s2_blend_q[l], l);
    end
  end

  function automatic logic [SinrWidth-1:0] blend_term(logic [SinrWidth-1:0] base,
                                                      term_parts_t prod);
    logic signed [TermProdWidth+1:0] sum;
    sum = (TermProdWidth + 2)'({1'b0, base}) * (2 ** WeightShift) +
          (TermProdWidth + 2)'(prod.high) * (2 ** TermSplitBits) + (TermProdWidth + 2)'(prod.low) +
          (TermProdWidth + 2)'(2 ** (WeightShift - 1));
    return SinrWidth'(sum >>> WeightShift);
  endfunction

  always_ff @(posedge clk_i) begin
    if (term_valid_s3_q) begin
      for (int l = 0; l < Lanes; l++) begin
        if (s3_q.tag.lane_mask[l]) begin
          terms_work_q[l][term_user_s3_q].inv_bias <= TermWidth'(blend_term(
              SinrWidth'(term_base_s3_q[l].inv_bias), term_prod_s3_q[l].inv_bias
          ));
          terms_work_q[l][term_user_s3_q].sinr <= blend_term(
              term_base_s3_q[l].sinr, term_prod_s3_q[l].sinr
          );
        end else begin
          terms_work_q[l][term_user_s3_q] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_q.valid && s3_q.eof) begin
      out_terms_q <= terms_work_q;
    end
  end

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
  assign out_o.w        = out_w_q;
  assign out_o.terms    = out_terms_q;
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
