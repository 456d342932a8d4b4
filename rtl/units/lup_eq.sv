module lup_eq
  import lup_pkg::*;
#(
  parameter cfg_t Cfg = CfgFr2
) (
  input  logic           clk_i,
  input  logic           rst_ni,
  input  job_ctx_array_t job_ctx_i,
  input  ipu_out_t       in_i,
  output eq_out_t        out_o,
  output stat_inc_t      stat_o
);

  localparam int unsigned MantWidth = 12;
  localparam int unsigned ExpWidth = 3;
  localparam int unsigned ProdWidth = 2 * MantWidth;
  localparam int unsigned ShiftedWidth = ProdWidth + 2 + 2 * (SampleWidth - MantWidth);
  localparam int unsigned AccWidth = 40;
  localparam int unsigned AccLowWidth = 20;
  localparam int unsigned AccHighWidth = AccWidth - AccLowWidth;
  localparam int unsigned RoundShift = 10;
  localparam int unsigned ShiftedAccWidth = AccWidth - RoundShift;
  localparam int unsigned MagWidth = SampleWidth - 1;
  localparam int unsigned LanePopWidth = $clog2(Users + 1);
  localparam int unsigned FramePopWidth = $clog2(Lanes * Users + 1);
  localparam int unsigned LaneSatWidth = $clog2(2 * Users + 1);
  localparam int unsigned SatPopWidth = $clog2(2 * Lanes * Users + 1);

  // a 16-bit part shifted right by MaxExp always fits the mantissa, so larger exponents never occur
  localparam int unsigned MaxExp = SampleWidth - MantWidth;
  localparam logic [AccLowWidth-1:0] RoundBias = AccLowWidth'(2 ** (RoundShift - 1));

  typedef struct packed {
    logic signed [MantWidth-1:0] re;
    logic signed [MantWidth-1:0] im;
    logic [ExpWidth-1:0]         exp;
  } vp_t;

  typedef struct packed {
    logic signed [ProdWidth-1:0] rr;
    logic signed [ProdWidth-1:0] ii;
    logic signed [ProdWidth-1:0] ri;
    logic signed [ProdWidth-1:0] ir;
  } prod_t;

  typedef struct packed {
    logic signed [ShiftedWidth-1:0] re;
    logic signed [ShiftedWidth-1:0] im;
  } term_cplx_t;

  typedef struct packed {
    logic signed [AccWidth-1:0] re;
    logic signed [AccWidth-1:0] im;
  } acc_t;

  // accumulator half words, the carry of the low half entering the high half one cycle later
  typedef struct packed {
    logic [AccHighWidth-1:0] high;
    logic                    carry;
    logic [AccLowWidth-1:0]  low;
  } acc_split_t;

  typedef struct packed {
    acc_split_t re;
    acc_split_t im;
  } acc_cplx_t;

  typedef struct packed {
    logic  valid;
    logic  sof;
    logic  eof;
    logic  eoj;
    slot_t eoj_slot;
  } ctl_t;

  typedef struct packed {
    logic  eof;
    logic  eoj;
    slot_t eoj_slot;
  } end_t;

  function automatic logic fits(logic signed [SampleWidth-1:0] part, int unsigned shift);
    logic signed [SampleWidth-1:0] upper;
    upper = part >>> (MantWidth - 1 + shift);
    return upper == '0 || upper == '1;
  endfunction

  // variable-point conversion: smallest shared exponent that fits both parts
  function automatic vp_t to_vp(cplx16_t value);
    vp_t result;
    logic [MaxExp-1:0] fit;
    logic [MaxExp:0] pick;
    for (int e = 0; e < MaxExp; e++) begin
      fit[e] = fits(value.re, e) && fits(value.im, e);
    end

    // fit is a thermometer code, so its lowest set bit picks the exponent
    pick   = {!fit[MaxExp-1], fit & ~{fit[MaxExp-2:0], 1'b0}};
    result = '0;
    for (int e = 0; e <= MaxExp; e++) begin
      if (pick[e]) begin
        result.re |= MantWidth'(value.re >>> e);
        result.im |= MantWidth'(value.im >>> e);
        result.exp |= ExpWidth'(e);
      end
    end
    return result;
  endfunction

  function automatic logic [MagWidth-1:0] magnitude(cplx16_t value);
    logic [SampleWidth-1:0] abs_re;
    logic [SampleWidth-1:0] abs_im;
    abs_re = value.re[SampleWidth-1] ? ~value.re : value.re;
    abs_im = value.im[SampleWidth-1] ? ~value.im : value.im;
    return (abs_re > abs_im) ? abs_re[MagWidth-1:0] : abs_im[MagWidth-1:0];
  endfunction

  // stage 1: gating decision and operand registers of each complex MAC
  ctl_t ctl_s1;
  vp_t [Lanes-1:0][Users-1:0] y_vp_s1;
  vp_t [Lanes-1:0][Users-1:0] w_vp_s1;
  logic [Lanes-1:0][Users-1:0] skip_s1;
  logic [Lanes-1:0][Users-1:0] count_s1;

  logic [UserCntWidth-1:0] users_in;
  logic [ThrWidth-1:0] thr_data_in;
  logic [ThrWidth-1:0] thr_matrix_in;
  logic [Users-1:0] user_active_in;
  vp_t [Lanes-1:0] y_vp_in;
  logic [Lanes-1:0][Users-1:0] gate_in;
  logic [Lanes-1:0][Users-1:0] skip_in;
  logic [Lanes-1:0][Users-1:0] load_in;

  assign users_in      = job_ctx_i[in_i.tag.slot].users;
  assign thr_data_in   = job_ctx_i[in_i.tag.slot].thr_data;
  assign thr_matrix_in = job_ctx_i[in_i.tag.slot].thr_matrix;

  always_comb begin
    for (int u = 0; u < Users; u++) begin
      user_active_in[u] = UserCntWidth'(u) < users_in;
    end
  end

  // A gated MAC, or one whose W entry is zero, loads nothing, so its multipliers and adders
  // keep their inputs, and its term is zeroed in stage 3. Skipping zero entries leaves the
  // result unchanged, and it keeps the operand copies of a lane apart in the builds without
  // gating, where equal copies would be joined into one register that drives every
  // multiplier of the lane. Columns at or above the job's user count are skipped as well,
  // because the interference columns of an IRC job carry nonzero W there.
  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      y_vp_in[l] = to_vp(in_i.y[l]);
      for (int u = 0; u < Users; u++) begin
        gate_in[l][u] = Cfg.has_gating && ({1'b0, magnitude(in_i.y[l])} < thr_data_in) &&
            ({1'b0, magnitude(in_i.w[l][u])} < thr_matrix_in);
        skip_in[l][u] = gate_in[l][u] || in_i.w[l][u] == '0 || !user_active_in[u];
        load_in[l][u] = in_i.valid && !skip_in[l][u];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_s1 <= '0;
    end else begin
      ctl_s1.valid    <= in_i.valid;
      ctl_s1.sof      <= in_i.valid & in_i.sof;
      ctl_s1.eof      <= in_i.valid & in_i.eof;
      ctl_s1.eoj      <= in_i.eoj;
      ctl_s1.eoj_slot <= in_i.eoj_slot;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_i.valid) begin
      for (int l = 0; l < Lanes; l++) begin
        for (int u = 0; u < Users; u++) begin
          skip_s1[l][u]  <= skip_in[l][u];
          count_s1[l][u] <= gate_in[l][u] & in_i.tag.lane_mask[l] & user_active_in[u];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < Lanes; l++) begin
      for (int u = 0; u < Users; u++) begin
        if (load_in[l][u]) begin
          y_vp_s1[l][u] <= y_vp_in[l];
          w_vp_s1[l][u] <= to_vp(in_i.w[l][u]);
        end
      end
    end
  end

  // stage 2: mantissa products
  ctl_t ctl_s2;
  prod_t [Lanes-1:0][Users-1:0] prod_s2;
  logic [Lanes-1:0][Users-1:0][ExpWidth:0] exp_s2;
  logic [Lanes-1:0][Users-1:0] skip_s2;
  logic [Lanes-1:0][LanePopWidth-1:0] lane_count_s2;
  logic [Lanes-1:0][Users-1:0] load_s1;

  assign load_s1 = {(Lanes * Users) {ctl_s1.valid}} & ~skip_s1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_s2 <= '0;
    end else begin
      ctl_s2 <= ctl_s1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctl_s1.valid) begin
      skip_s2 <= skip_s1;
      for (int l = 0; l < Lanes; l++) begin
        lane_count_s2[l] <= LanePopWidth'($countones(count_s1[l]));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < Lanes; l++) begin
      for (int u = 0; u < Users; u++) begin
        if (load_s1[l][u]) begin
          prod_s2[l][u].rr <= w_vp_s1[l][u].re * y_vp_s1[l][u].re;
          prod_s2[l][u].ii <= w_vp_s1[l][u].im * y_vp_s1[l][u].im;
          prod_s2[l][u].ri <= w_vp_s1[l][u].re * y_vp_s1[l][u].im;
          prod_s2[l][u].ir <= w_vp_s1[l][u].im * y_vp_s1[l][u].re;
          exp_s2[l][u]     <= {1'b0, w_vp_s1[l][u].exp} + {1'b0, y_vp_s1[l][u].exp};
        end
      end
    end
  end

  // stage 3: complex sums shifted back to the fixed-point grid
  ctl_t ctl_s3;
  term_cplx_t [Lanes-1:0][Users-1:0] term_s3;
  logic [FramePopWidth-1:0] frame_count_s3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_s3 <= '0;
    end else begin
      ctl_s3 <= ctl_s2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctl_s2.valid) begin
      logic [FramePopWidth-1:0] sum;
      sum = '0;
      for (int l = 0; l < Lanes; l++) begin
        sum += FramePopWidth'(lane_count_s2[l]);
        for (int u = 0; u < Users; u++) begin
          logic signed [ShiftedWidth-1:0] sum_re;
          logic signed [ShiftedWidth-1:0] sum_im;
          sum_re = ShiftedWidth'(prod_s2[l][u].rr) - ShiftedWidth'(prod_s2[l][u].ii);
          sum_im = ShiftedWidth'(prod_s2[l][u].ri) + ShiftedWidth'(prod_s2[l][u].ir);
          if (skip_s2[l][u]) begin
            term_s3[l][u] <= '0;
          end else begin
            term_s3[l][u].re <= sum_re <<< exp_s2[l][u];
            term_s3[l][u].im <= sum_im <<< exp_s2[l][u];
          end
        end
      end
      frame_count_s3 <= sum;
    end
  end

  // stage 4: accumulation in two half words, restarted by each frame with the rounding bias
  end_t ctl_s4;
  acc_cplx_t [Lanes-1:0][Users-1:0] acc_s4;
  logic [StatIncWidth-1:0] gated_s4;

  function automatic acc_split_t accumulate(acc_split_t acc, logic restart,
                                            logic signed [ShiftedWidth-1:0] term);
    logic [AccWidth-1:0] term_full;
    acc_split_t result;
    term_full = AccWidth'(term);
    {result.carry, result.low} = {1'b0, restart ? RoundBias : acc.low} +
                                 {1'b0, term_full[AccLowWidth-1:0]};
    result.high = (restart ? '0 : acc.high + AccHighWidth'(acc.carry)) +
                  term_full[AccWidth-1:AccLowWidth];
    return result;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_s4   <= '0;
      gated_s4 <= '0;
    end else begin
      ctl_s4.eof      <= ctl_s3.eof;
      ctl_s4.eoj      <= ctl_s3.eoj;
      ctl_s4.eoj_slot <= ctl_s3.eoj_slot;
      if (ctl_s3.valid) begin
        gated_s4 <= (ctl_s3.sof ? '0 : gated_s4) + StatIncWidth'(frame_count_s3);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctl_s3.valid) begin
      for (int l = 0; l < Lanes; l++) begin
        for (int u = 0; u < Users; u++) begin
          acc_s4[l][u].re <= accumulate(acc_s4[l][u].re, ctl_s3.sof, term_s3[l][u].re);
          acc_s4[l][u].im <= accumulate(acc_s4[l][u].im, ctl_s3.sof, term_s3[l][u].im);
        end
      end
    end
  end

  // stage 5: last carry of the finished frame
  end_t ctl_s5;
  acc_t [Lanes-1:0][Users-1:0] total_s5;
  logic [StatIncWidth-1:0] gated_s5;

  function automatic logic [AccWidth-1:0] resolve(acc_split_t acc);
    return {acc.high + AccHighWidth'(acc.carry), acc.low};
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_s5   <= '0;
      gated_s5 <= '0;
    end else begin
      ctl_s5.eof      <= ctl_s4.eof;
      ctl_s5.eoj      <= ctl_s4.eoj;
      ctl_s5.eoj_slot <= ctl_s4.eoj_slot;
      if (ctl_s4.eof) begin
        gated_s5 <= gated_s4;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctl_s4.eof) begin
      for (int l = 0; l < Lanes; l++) begin
        for (int u = 0; u < Users; u++) begin
          total_s5[l][u].re <= resolve(acc_s4[l][u].re);
          total_s5[l][u].im <= resolve(acc_s4[l][u].im);
        end
      end
    end
  end

  // frame tag, captured at the frame's end and held for the output
  frame_tag_t tag_hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_hold <= '0;
    end else if (in_i.valid && in_i.eof) begin
      tag_hold <= in_i.tag;
    end
  end

  // stage 6: saturation into the holding register
  logic done_q;
  logic eoj_q;
  slot_t eoj_slot_q;
  frame_tag_t tag_q;
  user_vec_t [Lanes-1:0] x_q;
  lane_terms_t terms_q;
  logic [Lanes-1:0][LaneSatWidth-1:0] lane_sat_q;
  logic [StatIncWidth-1:0] gated_q;
  logic [Users-1:0] user_active_hold;

  function automatic logic signed [EqOutWidth-1:0] saturate(
      logic signed [ShiftedAccWidth-1:0] shifted, output logic saturated);
    logic [ShiftedAccWidth-EqOutWidth:0] upper;
    upper = shifted[ShiftedAccWidth-1:EqOutWidth-1];
    saturated = !(upper == '0 || upper == '1);
    if (!saturated) begin
      return shifted[EqOutWidth-1:0];
    end
    return shifted[ShiftedAccWidth-1] ? EqOutWidth'(-(2 ** (EqOutWidth - 1))) :
                                        EqOutWidth'((2 ** (EqOutWidth - 1)) - 1);
  endfunction

  always_comb begin
    for (int u = 0; u < Users; u++) begin
      user_active_hold[u] = UserCntWidth'(u) < job_ctx_i[tag_hold.slot].users;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q     <= 1'b0;
      eoj_q      <= 1'b0;
      eoj_slot_q <= '0;
      tag_q      <= '0;
      gated_q    <= '0;
    end else begin
      done_q     <= ctl_s5.eof;
      eoj_q      <= ctl_s5.eoj;
      eoj_slot_q <= ctl_s5.eoj_slot;
      if (ctl_s5.eof) begin
        tag_q   <= tag_hold;
        gated_q <= gated_s5;
      end
    end
  end

  // saturations are counted per lane here, for valid lanes and active users only
  always_ff @(posedge clk_i) begin
    if (ctl_s5.eof) begin
      terms_q <= in_i.terms;
      for (int l = 0; l < Lanes; l++) begin
        logic [LaneSatWidth-1:0] count;
        count = '0;
        for (int u = 0; u < Users; u++) begin
          logic sat_re;
          logic sat_im;
          x_q[l][u].re <= saturate(total_s5[l][u].re[AccWidth-1:RoundShift], sat_re);
          x_q[l][u].im <= saturate(total_s5[l][u].im[AccWidth-1:RoundShift], sat_im);
          if (tag_hold.lane_mask[l] && user_active_hold[u]) begin
            count += LaneSatWidth'(sat_re) + LaneSatWidth'(sat_im);
          end
        end
        lane_sat_q[l] <= count;
      end
    end
  end

  always_comb begin
    out_o.done     = done_q;
    out_o.tag      = tag_q;
    out_o.x        = x_q;
    out_o.terms    = terms_q;
    out_o.eoj      = eoj_q;
    out_o.eoj_slot = eoj_slot_q;
  end

  // statistics of the finished frame
  logic stat_valid_q;
  slot_t stat_slot_q;
  logic [SatPopWidth-1:0] sat_count_q;
  logic [StatIncWidth-1:0] stat_gated_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_valid_q <= 1'b0;
      stat_slot_q  <= '0;
      sat_count_q  <= '0;
      stat_gated_q <= '0;
    end else begin
      stat_valid_q <= done_q;
      if (done_q) begin
        logic [SatPopWidth-1:0] count;
        count = '0;
        for (int l = 0; l < Lanes; l++) begin
          count += SatPopWidth'(lane_sat_q[l]);
        end
        stat_slot_q  <= tag_q.slot;
        sat_count_q  <= count;
        stat_gated_q <= gated_q;
      end
    end
  end

  always_comb begin
    stat_o.valid       = stat_valid_q;
    stat_o.slot        = stat_slot_q;
    stat_o.saturations = StatIncWidth'(sat_count_q);
    stat_o.floors      = '0;
    stat_o.gated       = stat_gated_q;
  end

  // frames are 64 contiguous samples, so results never collide with the next frame's
  frame_starts_after_frame_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_i.valid && in_i.sof |-> !ctl_s1.valid || ctl_s1.eof)
  else $error("lup_eq: frame started inside another frame");

  frames_apart_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_i.valid && in_i.eof |=> !(in_i.valid && in_i.eof) [* Antennas - 1])
  else $error("lup_eq: frames closer than one frame length");

  token_alone_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_i.eoj |-> !in_i.valid)
  else $error("lup_eq: end-of-job token carries data");

  token_behind_result_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(done_q && eoj_q))
  else $error("lup_eq: token overtook a frame result");

  // verilog_format: off
  for (genvar l = 0; l < Lanes; l++) begin : g_hold_check
    for (genvar u = 0; u < Users; u++) begin : g_user
      gated_operands_hold_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        in_i.valid && skip_in[l][u] |=> $stable({y_vp_s1[l][u], w_vp_s1[l][u]}))
      else $error("lup_eq: gated MAC of lane %0d user %0d changed its operands", l, u);

      gated_products_hold_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        ctl_s1.valid && skip_s1[l][u] |=> $stable({prod_s2[l][u], exp_s2[l][u]}))
      else $error("lup_eq: gated MAC of lane %0d user %0d changed its products", l, u);
    end
  end
  // verilog_format: on

  if (!Cfg.has_gating) begin : g_no_gating_check
    no_gating_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stat_o.gated == '0)
    else $error("lup_eq: gating reported in a build without gating");
  end

endmodule
