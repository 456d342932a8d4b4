module lup_job_engine_check
  import lup_pkg::*;
#(
  parameter cfg_t Cfg = CfgFr2
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          load_i,
  input  logic                          start_i,
  input  logic        [RdDataWidth-1:0] desc_i,
  input  logic                          cancel_i,
  output logic                          busy_o,
  output logic                          done_o,
  output desc_error_e                   error_o,
  output job_ctx_t                      ctx_o
);

  // descriptor bit offsets
  localparam int unsigned OffUsers = 0;
  localparam int unsigned OffSymbols = 8;
  localparam int unsigned OffStride = 16;
  localparam int unsigned OffMode = 24;
  localparam int unsigned OffNsc = 32;
  localparam int unsigned OffInterference = 48;
  localparam int unsigned OffOptions = 56;
  localparam int unsigned OffNoise = 64;
  localparam int unsigned OffThrData = 96;
  localparam int unsigned OffThrMatrix = 112;
  localparam int unsigned OffHBase = 128;
  localparam int unsigned OffYBase = 192;
  localparam int unsigned OffYPitch = 256;
  localparam int unsigned OffCookie = 320;
  localparam int unsigned OffBits = 384;
  localparam int unsigned OffReserved1 = OffBits + Users * QmWidth;
  localparam int unsigned OffSetStarts = 448;
  localparam int unsigned OffLlrBase = 512;
  localparam int unsigned FieldWidth = 64;
  localparam int unsigned OffReserved2 = OffLlrBase + Users * FieldWidth;
  localparam int unsigned DescWidth = DescriptorBytes * 8;
  localparam int unsigned Reserved1Width = OffSetStarts - OffReserved1;
  localparam int unsigned Reserved2Width = DescWidth - OffReserved2;
  localparam int unsigned ByteWidth = 8;
  localparam int unsigned HalfWidth = 16;
  localparam int unsigned OffPriorBase = OffSetStarts + HalfWidth;

  // derived widths
  localparam int unsigned AlignBits = 7;
  localparam int unsigned VectorShift = 8;
  localparam int unsigned EndWidth = AddrWidth + 1;
  localparam int unsigned YEndWidth = AddrWidth + SymWidth + 1;
  localparam int unsigned BasepointWidth = GroupWidth + 2;
  localparam int unsigned HUnitsWidth = BasepointWidth + UserCntWidth;
  localparam int unsigned HSetsWidth = HUnitsWidth + SetWidth;
  localparam int unsigned ColumnSumWidth = ByteWidth + 1;
  localparam int unsigned SymNscWidth = SymWidth + NscWidth;
  localparam int unsigned LlrLenWidth = SymNscWidth + QmWidth;
  localparam int unsigned MinNsc = 12;
  localparam int unsigned Stride5 = 5;
  localparam int unsigned Stride15 = 15;
  localparam int unsigned Pairs = Users * (Users - 1) / 2;
  localparam int unsigned SplitBits = 24;
  localparam int unsigned PitchUnitWidth = AddrWidth - 7;
  localparam int unsigned PitchSplit = 21;
  localparam int unsigned PartWidth = PitchUnitWidth - PitchSplit + SymWidth + 1;
  localparam int unsigned SoftInputBit = 0;
  localparam int unsigned PriorUnitWidth = AddrWidth - AlignBits;
  localparam int unsigned PriorEndWidth = PriorUnitWidth + 1;
  localparam int unsigned PriorSgWidth = SymWidth + GroupWidth;
  localparam int unsigned PriorBlocksWidth = PriorSgWidth + UserCntWidth;

  // schedule: the LLR region ends settle in five steps, then one pair per
  // cycle enters a three-stage compare
  localparam int unsigned SweepStart = 5;
  localparam int unsigned DoneStep = SweepStart + Pairs + 3;
  localparam int unsigned StepWidth = $clog2(DoneStep + 1);

  typedef logic [EndWidth-1:0] end_t;

  logic                                  busy_q;
  logic [ StepWidth-1:0]                 step_q;
  logic [ DescWidth-1:0]                 desc_q;

  // descriptor fields
  logic [ ByteWidth-1:0]                 users;
  logic [ ByteWidth-1:0]                 symbols;
  logic [ ByteWidth-1:0]                 stride;
  logic [ ByteWidth-1:0]                 mode;
  logic [ HalfWidth-1:0]                 nsc;
  logic [ ByteWidth-1:0]                 interference;
  logic [ ByteWidth-1:0]                 options;
  logic                                  soft_input;
  logic [ AddrWidth-1:0]                 prior_base;
  logic [FieldWidth-1:0]                 h_base;
  logic [FieldWidth-1:0]                 y_base;
  logic [FieldWidth-1:0]                 y_pitch;
  logic [ HalfWidth-1:0]                 set_field;
  logic [     Users-1:0][   QmWidth-1:0] qm;
  logic [     Users-1:0][FieldWidth-1:0] llr_base;

  assign users = desc_q[OffUsers+:ByteWidth];
  assign symbols = desc_q[OffSymbols+:ByteWidth];
  assign stride = desc_q[OffStride+:ByteWidth];
  assign mode = desc_q[OffMode+:ByteWidth];
  assign nsc = desc_q[OffNsc+:HalfWidth];
  assign interference = desc_q[OffInterference+:ByteWidth];
  assign options = desc_q[OffOptions+:ByteWidth];
  assign soft_input = Cfg.has_soft_input && options[SoftInputBit];
  assign prior_base = desc_q[OffPriorBase+:AddrWidth];
  assign h_base = desc_q[OffHBase+:FieldWidth];
  assign y_base = desc_q[OffYBase+:FieldWidth];
  assign y_pitch = desc_q[OffYPitch+:FieldWidth];
  assign set_field = desc_q[OffSetStarts+:HalfWidth];
  assign qm = desc_q[OffBits+:Users*QmWidth];
  assign llr_base = desc_q[OffLlrBase+:Users*FieldWidth];

  function automatic logic beyond_limit(input logic [YEndWidth-1:0] end_address);
    // the exclusive end of a region lies above 2^48
    return (end_address > YEndWidth'(1) << AddrWidth);
  endfunction

  function automatic logic multiple_of_three(input logic [NscWidth-3:0] value);
    // base-4 digits sum to the value modulo 3
    logic [3:0] digits;
    logic [2:0] folded;
    digits = '0;
    for (int i = 0; i < (NscWidth - 2) / 2; i++) begin
      digits += 4'(value[2*i+:2]);
    end
    folded = 3'(digits[1:0]) + 3'(digits[3:2]);
    return (folded == 3'd0) || (folded == 3'd3) || (folded == 3'd6);
  endfunction

  // control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      step_q <= '0;
    end else if (start_i) begin
      busy_q <= 1'b1;
      step_q <= '0;
    end else if (cancel_i || (busy_q && step_q == StepWidth'(DoneStep))) begin
      busy_q <= 1'b0;
    end else if (busy_q) begin
      step_q <= step_q + 1'b1;
    end
  end

  // Beats shift in from the top, so the first beat ends up lowest. The symbol
  // count less one is taken with the last beat, off the pitch product path.
  logic [SymWidth-1:0] sym_minus_one;
  logic [SymWidth-1:0] first_symbols;

  if (DescBeats > 1) begin : g_burst
    assign first_symbols = desc_q[RdDataWidth+OffSymbols+:SymWidth];

    always_ff @(posedge clk_i) begin
      if (load_i) begin
        desc_q <= {desc_i, desc_q[DescWidth-1:RdDataWidth]};
      end
    end
  end else begin : g_beat
    assign first_symbols = desc_i[OffSymbols+:SymWidth];

    always_ff @(posedge clk_i) begin
      if (load_i) begin
        desc_q <= desc_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      sym_minus_one <= first_symbols - 1'b1;
    end
  end

  // Every sum wider than SplitBits is split over two stages at bit SplitBits,
  // because the carry chain of a full 48-bit add does not fit one cycle.

  // stage 1: field checks, products of narrow fields, low halves
  logic                      fail_users_q;
  logic                      fail_symbols_q;
  logic                      fail_nsc_q;
  logic                      fail_stride_q;
  logic                      fail_mode_q;
  logic                      fail_qm_q;
  logic                      fail_reserved_q;
  logic                      fail_set_starts_q;
  logic                      fail_h_align_q;
  logic                      fail_y_align_q;
  logic                      fail_pitch_align_q;
  logic                      fail_llr_high_q;
  logic [         Users-1:0] active_q;
  logic [  UserCntWidth-1:0] columns_q;
  logic [    GroupWidth-1:0] groups_q;
  logic [  LaneIdxWidth-1:0] tail_q;
  logic                      stride5_q;
  logic [   SymNscWidth-1:0] sym_nsc_q;
  logic [     PartWidth-1:0] pitch_lo_even_q;
  logic [     PartWidth-1:0] pitch_lo_odd_q;
  logic [     PartWidth-1:0] pitch_hi_even_q;
  logic [     PartWidth-1:0] pitch_hi_odd_q;
  logic [       SplitBits:0] y_first_lo_q;
  logic [    MaxSymbols-1:0] set_starts_q;
  logic [        SetWidth:0] sets_q;
  logic                      fail_prior_align_q;

  logic [         Users-1:0] active;
  logic [ColumnSumWidth-1:0] columns;
  logic [PitchUnitWidth-1:0] pitch_units;
  logic [     PartWidth-1:0] pitch_lo;
  logic [     PartWidth-1:0] pitch_hi;
  logic [     SplitBits-1:0] y_size;
  logic                      nsc_third;
  logic                      qm_reserved;
  logic                      tail_reserved;
  logic [    MaxSymbols-1:1] early_starts;
  logic [    MaxSymbols-1:1] late_starts;
  logic [        SetWidth:0] set_count;

  // reserved bytes between the bits per symbol and the set starts, only with 8 users
  if (Reserved1Width > 0) begin : g_qm_reserved
    assign qm_reserved = (desc_q[OffReserved1+:Reserved1Width] != '0);
  end else begin : g_no_qm_reserved
    assign qm_reserved = 1'b0;
  end

  // reserved bytes after the LLR bases, only in the 256-byte descriptor
  if (Reserved2Width > 0) begin : g_tail_reserved
    assign tail_reserved = (desc_q[DescWidth-1:OffReserved2] != '0);
  end else begin : g_no_tail_reserved
    assign tail_reserved = 1'b0;
  end

  always_comb begin
    for (int u = 0; u < Users; u++) begin
      active[u] = (ByteWidth'(u) < users);
    end
    columns = ColumnSumWidth'(users) + ColumnSumWidth'(interference);
    pitch_units = y_pitch[AddrWidth-1:AlignBits];
    pitch_lo = PartWidth'(pitch_units[PitchSplit-1:0]);
    pitch_hi = PartWidth'(pitch_units[PitchUnitWidth-1:PitchSplit]);
    y_size = SplitBits'(nsc[NscWidth-1:0]) << VectorShift;
    nsc_third = multiple_of_three(nsc[NscWidth-1:2]);
    set_count = (SetWidth + 1)'(1);
    for (int s = 1; s < MaxSymbols; s++) begin
      early_starts[s] = set_field[s] && (ByteWidth'(s) < symbols);
      late_starts[s]  = set_field[s] && (ByteWidth'(s) >= symbols);
      set_count += (SetWidth + 1)'(early_starts[s]);
    end
  end

  always_ff @(posedge clk_i) begin
    fail_users_q <= (users == '0) || (columns > ColumnSumWidth'(Cfg.users));
    fail_symbols_q <= (symbols == '0) || (symbols > ByteWidth'(MaxSymbols));
    fail_nsc_q <= (nsc < HalfWidth'(MinNsc)) || (nsc > HalfWidth'(MaxSubcarriers)) ||
        (nsc[1:0] != 2'b00) || !nsc_third;
    fail_stride_q <= (stride != ByteWidth'(Stride5)) && (stride != ByteWidth'(Stride15));
    fail_mode_q <= (mode > ByteWidth'(1)) || ((mode == ByteWidth'(1)) && !Cfg.has_fft);
    fail_qm_q <= 1'b0;
    for (int u = 0; u < Users; u++) begin
      if (active[u]) begin
        if (qm[u] != 4'd2 && qm[u] != 4'd4 && qm[u] != 4'd6 && qm[u] != 4'd8) begin
          fail_qm_q <= 1'b1;
        end
      end else if (qm[u] != '0) begin
        fail_qm_q <= 1'b1;
      end
    end
    fail_reserved_q <= (options[ByteWidth-1:SoftInputBit+1] != '0) ||
        (!Cfg.has_soft_input && options[SoftInputBit]) || qm_reserved || set_field[0] ||
        (set_field[HalfWidth-1:MaxSymbols] != '0) || tail_reserved;
    fail_set_starts_q <= (late_starts != '0);
    fail_h_align_q <= (h_base[AlignBits-1:0] != '0) || (h_base[FieldWidth-1:AddrWidth] != '0);
    fail_y_align_q <= (y_base[AlignBits-1:0] != '0) || (y_base[FieldWidth-1:AddrWidth] != '0);
    fail_pitch_align_q <= (y_pitch[AlignBits-1:0] != '0) || (y_pitch[FieldWidth-1:AddrWidth] != '0);
    fail_llr_high_q <= 1'b0;
    for (int u = 0; u < Users; u++) begin
      if (active[u] && llr_base[u][FieldWidth-1:AddrWidth] != '0) begin
        fail_llr_high_q <= 1'b1;
      end
    end
    active_q <= active;
    columns_q <= columns[UserCntWidth-1:0];
    groups_q <= GroupWidth'((nsc[NscWidth-1:0] + NscWidth'(Lanes - 1)) >> LaneIdxWidth);
    tail_q <= nsc[LaneIdxWidth-1:0];
    stride5_q <= (stride == ByteWidth'(Stride5));
    sym_nsc_q <= SymNscWidth'(symbols[SymWidth-1:0]) * SymNscWidth'(nsc[NscWidth-1:0]);
    pitch_lo_even_q <= (sym_minus_one[0] ? pitch_lo : '0) + (sym_minus_one[2] ? pitch_lo << 2 : '0);
    pitch_lo_odd_q <= (sym_minus_one[1] ? pitch_lo << 1 : '0) + (sym_minus_one[3] ? pitch_lo << 3 : '0);
    pitch_hi_even_q <= (sym_minus_one[0] ? pitch_hi : '0) + (sym_minus_one[2] ? pitch_hi << 2 : '0);
    pitch_hi_odd_q <= (sym_minus_one[1] ? pitch_hi << 1 : '0) + (sym_minus_one[3] ? pitch_hi << 3 : '0);
    y_first_lo_q <= (SplitBits + 1)'(y_base[SplitBits-1:0]) + (SplitBits + 1)'(y_size);
    set_starts_q <= {early_starts, 1'b1};
    sets_q <= set_count;
    fail_prior_align_q <= soft_input ? (prior_base[AlignBits-1:0] != '0) : (prior_base != '0);
  end

  // stage 2: basepoints, LLR region lengths, pitch partial products, end of symbol 0
  logic [BasepointWidth-1:0]                  basepoints_q;
  logic [         Users-1:0][LlrLenWidth-1:0] llr_len_q;
  logic [     PartWidth-1:0]                  pitch_lo_q;
  logic [     PartWidth-1:0]                  pitch_hi_q;
  logic [      EndWidth-1:0]                  y_first_end_q;
  logic [BasepointWidth-1:0]                  last_basepoints;
  logic [BasepointWidth-1:0]                  full_groups;

  always_comb begin
    full_groups = BasepointWidth'(groups_q) - 1'b1;
    if (stride5_q) begin
      last_basepoints = (tail_q == '0) ? BasepointWidth'(4) : BasepointWidth'(tail_q >> 2);
    end else begin
      last_basepoints = (tail_q == '0) ? BasepointWidth'(2) : BasepointWidth'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    basepoints_q <= (stride5_q ? full_groups << 2 : full_groups << 1) + last_basepoints;
    for (int u = 0; u < Users; u++) begin
      llr_len_q[u] <= (qm[u][3] ? LlrLenWidth'(sym_nsc_q) << 3 : '0) +
          (qm[u][2] ? LlrLenWidth'(sym_nsc_q) << 2 : '0) +
          (qm[u][1] ? LlrLenWidth'(sym_nsc_q) << 1 : '0) +
          (qm[u][0] ? LlrLenWidth'(sym_nsc_q) : '0);
    end
    pitch_lo_q <= pitch_lo_even_q + pitch_lo_odd_q;
    pitch_hi_q <= pitch_hi_even_q + pitch_hi_odd_q;
    y_first_end_q <= {
      (EndWidth - SplitBits)'(y_base[AddrWidth-1:SplitBits]) +
                      (EndWidth - SplitBits)'(y_first_lo_q[SplitBits]),
      y_first_lo_q[SplitBits-1:0]
    };
  end

  // stage 3: pitch product, H units, low halves of the LLR region ends
  logic [HUnitsWidth-1:0]              h_units_q;
  logic [  YEndWidth-1:0]              pitch_bytes_q;
  logic [      Users-1:0][SplitBits:0] llr_lo_q;
  logic                                fail_y_first_q;

  always_ff @(posedge clk_i) begin
    h_units_q <= HUnitsWidth'(basepoints_q) * HUnitsWidth'(columns_q);
    pitch_bytes_q <= YEndWidth'({PartWidth'(pitch_hi_q + (pitch_lo_q >> PitchSplit)),
                                 pitch_lo_q[PitchSplit-1:0]}) << AlignBits;
    for (int u = 0; u < Users; u++) begin
      llr_lo_q[u] <= (SplitBits + 1)'(llr_base[u][SplitBits-1:0]) + (SplitBits + 1)'(llr_len_q[u]);
    end
    fail_y_first_q <= beyond_limit(YEndWidth'(y_first_end_q));
  end

  // stage 4: H units of every set, LLR region ends, low half of the last-symbol end
  end_t [Users-1:0] llr_end_q;
  logic [HSetsWidth-1:0] h_set_units_q;
  logic [SplitBits:0] y_last_lo_q;

  always_ff @(posedge clk_i) begin
    for (int u = 0; u < Users; u++) begin
      llr_end_q[u] <= {
        (EndWidth - SplitBits)'(llr_base[u][AddrWidth-1:SplitBits]) +
                       (EndWidth - SplitBits)'(llr_lo_q[u][SplitBits]),
        llr_lo_q[u][SplitBits-1:0]
      };
    end
    h_set_units_q <= HSetsWidth'(h_units_q) * HSetsWidth'(sets_q);
    y_last_lo_q <= (SplitBits + 1)'(y_first_end_q[SplitBits-1:0]) +
        (SplitBits + 1)'(pitch_bytes_q[SplitBits-1:0]);
  end

  // stage 5: low half of the H end, high halves of the others
  logic [SplitBits:0] h_lo_q;
  logic [EndWidth-1:0] h_size;
  logic [YEndWidth-1:0] y_last_end_q;
  logic fail_llr_range_q;

  assign h_size = EndWidth'(h_set_units_q) << VectorShift;

  always_ff @(posedge clk_i) begin
    h_lo_q <= (SplitBits + 1)'(h_base[SplitBits-1:0]) + (SplitBits + 1)'(h_size[SplitBits-1:0]);
    y_last_end_q <= {
      (YEndWidth - SplitBits)'(y_first_end_q[EndWidth-1:SplitBits]) +
                     (YEndWidth - SplitBits)'(pitch_bytes_q[YEndWidth-1:SplitBits]) +
                     (YEndWidth - SplitBits)'(y_last_lo_q[SplitBits]),
      y_last_lo_q[SplitBits-1:0]
    };
    fail_llr_range_q <= 1'b0;
    for (int u = 0; u < Users; u++) begin
      if (active_q[u] && beyond_limit(YEndWidth'(llr_end_q[u]))) begin
        fail_llr_range_q <= 1'b1;
      end
    end
  end

  // stage 6: high half of the H end, last-symbol range check
  logic [EndWidth-1:0] h_end_q;
  logic fail_y_last_q;

  always_ff @(posedge clk_i) begin
    h_end_q <= {
      (EndWidth - SplitBits)'(h_base[AddrWidth-1:SplitBits]) +
                (EndWidth - SplitBits)'(h_size[EndWidth-1:SplitBits]) +
                (EndWidth - SplitBits)'(h_lo_q[SplitBits]),
      h_lo_q[SplitBits-1:0]
    };
    fail_y_last_q <= beyond_limit(y_last_end_q);
  end

  // stage 7: H range check
  logic fail_h_range_q;

  always_ff @(posedge clk_i) begin
    fail_h_range_q <= beyond_limit(YEndWidth'(h_end_q));
  end

  // Prior region in 128-byte units, staged as the H region: blocks S*G*U, then
  // the end base + 1 + S*G*U split at bit SplitBits, then the range check.
  logic [    PriorSgWidth-1:0] prior_sg_q;
  logic [PriorBlocksWidth-1:0] prior_blocks_q;
  logic [         SplitBits:0] prior_lo_q;
  logic [   PriorEndWidth-1:0] prior_end_q;
  logic                        fail_prior_range_q;
  logic [  PriorUnitWidth-1:0] prior_units;

  assign prior_units = prior_base[AddrWidth-1:AlignBits];

  always_ff @(posedge clk_i) begin
    prior_sg_q <= PriorSgWidth'(symbols[SymWidth-1:0]) * PriorSgWidth'(groups_q);
    prior_blocks_q <= PriorBlocksWidth'(prior_sg_q) * PriorBlocksWidth'(users[UserCntWidth-1:0]);
    prior_lo_q <= (SplitBits + 1)'(prior_units[SplitBits-1:0]) + (SplitBits + 1)'(prior_blocks_q) +
        (SplitBits + 1)'(1);
    prior_end_q <= {
      (PriorEndWidth - SplitBits)'(prior_units[PriorUnitWidth-1:SplitBits]) +
                    (PriorEndWidth - SplitBits)'(prior_lo_q[SplitBits]),
      prior_lo_q[SplitBits-1:0]
    };
    fail_prior_range_q <= soft_input && (prior_end_q > PriorEndWidth'(1) << PriorUnitWidth);
  end

  // overlap sweep over user pairs (first, second), first below second
  logic [UserIdxWidth-1:0] first_q;
  logic [UserIdxWidth-1:0] second_q;
  logic                    sweep_q;
  logic                    pair_valid_q;
  logic                    pair_active_q;
  end_t                    first_base_q;
  end_t                    first_end_q;
  end_t                    second_base_q;
  end_t                    second_end_q;
  logic                    compare_valid_q;
  logic                    compare_active_q;
  logic [             1:0] high_less_q;
  logic [             1:0] high_equal_q;
  logic [             1:0] low_less_q;
  logic                    overlap_q;
  logic                    last_pair;

  assign last_pair = (first_q == UserIdxWidth'(Users - 2)) &&
      (second_q == UserIdxWidth'(Users - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= '0;
      second_q <= '0;
      sweep_q <= 1'b0;
      pair_valid_q <= 1'b0;
      compare_valid_q <= 1'b0;
      overlap_q <= 1'b0;
    end else begin
      pair_valid_q <= sweep_q;
      compare_valid_q <= pair_valid_q;
      if (busy_q && step_q == StepWidth'(SweepStart)) begin
        first_q   <= '0;
        second_q  <= UserIdxWidth'(1);
        sweep_q   <= 1'b1;
        overlap_q <= 1'b0;
      end else if (sweep_q) begin
        if (last_pair || cancel_i) begin
          sweep_q <= 1'b0;
        end else if (second_q == UserIdxWidth'(Users - 1)) begin
          first_q  <= first_q + 1'b1;
          second_q <= first_q + UserIdxWidth'(2);
        end else begin
          second_q <= second_q + 1'b1;
        end
      end
      // regions [first_base, first_end) and [second_base, second_end) overlap
      if (compare_valid_q && compare_active_q &&
          (high_less_q[0] || (high_equal_q[0] && low_less_q[0])) &&
          (high_less_q[1] || (high_equal_q[1] && low_less_q[1]))) begin
        overlap_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    pair_active_q <= active_q[first_q] && active_q[second_q];
    first_base_q <= EndWidth'(llr_base[first_q][AddrWidth-1:0]);
    first_end_q <= llr_end_q[first_q];
    second_base_q <= EndWidth'(llr_base[second_q][AddrWidth-1:0]);
    second_end_q <= llr_end_q[second_q];

    compare_active_q <= pair_active_q;
    high_less_q[0] <= first_base_q[EndWidth-1:SplitBits] < second_end_q[EndWidth-1:SplitBits];
    high_equal_q[0] <= first_base_q[EndWidth-1:SplitBits] == second_end_q[EndWidth-1:SplitBits];
    low_less_q[0] <= first_base_q[SplitBits-1:0] < second_end_q[SplitBits-1:0];
    high_less_q[1] <= second_base_q[EndWidth-1:SplitBits] < first_end_q[EndWidth-1:SplitBits];
    high_equal_q[1] <= second_base_q[EndWidth-1:SplitBits] == first_end_q[EndWidth-1:SplitBits];
    low_less_q[1] <= second_base_q[SplitBits-1:0] < first_end_q[SplitBits-1:0];
  end

  // result, smallest failing code first
  desc_error_e error_d;
  desc_error_e error_q;
  logic        done_q;

  always_comb begin
    error_d = DescOk;
    if (fail_users_q) error_d = DescUsers;
    else if (fail_symbols_q) error_d = DescSymbols;
    else if (fail_nsc_q) error_d = DescNsc;
    else if (fail_stride_q) error_d = DescStride;
    else if (fail_mode_q) error_d = DescMode;
    else if (fail_qm_q) error_d = DescQm;
    else if (fail_h_align_q || fail_h_range_q) error_d = DescHBase;
    else if (fail_y_align_q || fail_y_first_q) error_d = DescYBase;
    else if (fail_pitch_align_q || fail_y_last_q) error_d = DescYPitch;
    else if (fail_llr_high_q || fail_llr_range_q) error_d = DescLlrBase;
    else if (overlap_q) error_d = DescLlrOverlap;
    else if (fail_reserved_q) error_d = DescReserved;
    else if (fail_set_starts_q) error_d = DescSetStarts;
    else if (fail_prior_align_q || fail_prior_range_q) error_d = DescPriorBase;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q  <= 1'b0;
      error_q <= DescOk;
    end else begin
      done_q  <= busy_q && !cancel_i && (step_q == StepWidth'(DoneStep));
      error_q <= error_d;
    end
  end

  // decoded context
  lane_mask_t last_mask_q;

  always_ff @(posedge clk_i) begin
    last_mask_q <= (tail_q == '0) ? '1 : lane_mask_t'((1 << tail_q) - 1);
  end

  always_comb begin
    ctx_o = '0;
    ctx_o.cookie = desc_q[OffCookie+:CookieWidth];
    ctx_o.nsc = nsc[NscWidth-1:0];
    ctx_o.groups = groups_q;
    ctx_o.last_mask = last_mask_q;
    ctx_o.nsym = symbols[SymWidth-1:0];
    ctx_o.users = users[UserCntWidth-1:0];
    ctx_o.columns = columns_q;
    ctx_o.qm = qm;
    ctx_o.stride15 = (stride == ByteWidth'(Stride15));
    ctx_o.beamspace = mode[0];
    ctx_o.thr_data = desc_q[OffThrData+:ThrWidth];
    ctx_o.thr_matrix = desc_q[OffThrMatrix+:ThrWidth];
    ctx_o.noise_var = desc_q[OffNoise+:NoiseWidth];
    ctx_o.h_base = h_base[AddrWidth-1:0];
    ctx_o.y_base = y_base[AddrWidth-1:0];
    ctx_o.y_pitch = y_pitch[AddrWidth-1:0];
    ctx_o.set_starts = set_starts_q;
    ctx_o.sets = sets_q;
    ctx_o.set_pitch = addr_t'(h_units_q) << VectorShift;
    ctx_o.soft_input = soft_input;
    ctx_o.prior_base = prior_base;
    for (int u = 0; u < Users; u++) begin
      ctx_o.llr_base[u] = llr_base[u][AddrWidth-1:0];
      ctx_o.loading[u]  = LoadWidth'(desc_q[OffNoise+:NoiseWidth]);
    end
  end

  assign busy_o  = busy_q;
  assign done_o  = done_q;
  assign error_o = error_q;

  // the range stages, the prior region's included, settle by step 7
  if (DoneStep <= 7) begin : g_bad_schedule
    $error("descriptor check schedule ends before its range stages settle");
  end

  // assertions
  // verilog_format: off
  start_when_idle_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> !busy_q);

  start_with_load_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> load_i);

  load_when_idle_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_i |-> !busy_q);

  done_after_busy_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_q |-> $past(busy_q) && !busy_q);

  step_bounded_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    busy_q |-> step_q <= StepWidth'(DoneStep));

  sweep_ordered_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    sweep_q |-> first_q < second_q);

  sweep_ends_before_done_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    busy_q && step_q == StepWidth'(DoneStep) |-> !sweep_q && !pair_valid_q && !compare_valid_q);

  columns_of_passed_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_q && error_q == DescOk |->
    ctx_o.users != '0 && ctx_o.users <= ctx_o.columns && ctx_o.columns <= UserCntWidth'(Users));

  sets_of_passed_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_q && error_q == DescOk |->
    ctx_o.set_starts[0] && (ctx_o.set_starts >> ctx_o.nsym) == '0 &&
        ctx_o.sets == (SetWidth + 1)'($countones(ctx_o.set_starts)));
  // verilog_format: on

endmodule
