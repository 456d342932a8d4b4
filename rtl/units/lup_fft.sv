module lup_fft
  import lup_pkg::*;
#(
  parameter cfg_t Cfg = CfgFr2
) (
  input  logic       clk_i,
  input  logic       rst_ni,
  input  lane_beat_t lane_i,
  output lane_beat_t lane_o,
  output stat_inc_t  stat_o
);

  localparam int unsigned Stages = 6;
  localparam int unsigned DataWidth = 20;
  localparam int unsigned PosWidth = Stages;
  localparam int unsigned TwiddleIdxWidth = Stages - 1;
  localparam int unsigned Twiddles = 2 ** TwiddleIdxWidth;
  localparam int unsigned PostStages = 4;
  localparam int unsigned Latency = 1 + (Antennas - 1) + Stages * PostStages + 1;

  typedef struct packed {
    logic  valid;
    logic  sof;
    logic  eof;
    logic  beamspace;
    logic  eoj;
    slot_t eoj_slot;
  } ctl_t;

  // tw(k) = round(16384 cos(2 pi k / 64)), round(-16384 sin(2 pi k / 64))
  localparam logic signed [Twiddles-1:0][SampleWidth-1:0] TwiddleRe = {
    -16'sd16305,
    -16'sd16069,
    -16'sd15679,
    -16'sd15137,
    -16'sd14449,
    -16'sd13623,
    -16'sd12665,
    -16'sd11585,
    -16'sd10394,
    -16'sd9102,
    -16'sd7723,
    -16'sd6270,
    -16'sd4756,
    -16'sd3196,
    -16'sd1606,
    16'sd0,
    16'sd1606,
    16'sd3196,
    16'sd4756,
    16'sd6270,
    16'sd7723,
    16'sd9102,
    16'sd10394,
    16'sd11585,
    16'sd12665,
    16'sd13623,
    16'sd14449,
    16'sd15137,
    16'sd15679,
    16'sd16069,
    16'sd16305,
    16'sd16384
  };

  localparam logic signed [Twiddles-1:0][SampleWidth-1:0] TwiddleIm = {
    -16'sd1606,
    -16'sd3196,
    -16'sd4756,
    -16'sd6270,
    -16'sd7723,
    -16'sd9102,
    -16'sd10394,
    -16'sd11585,
    -16'sd12665,
    -16'sd13623,
    -16'sd14449,
    -16'sd15137,
    -16'sd15679,
    -16'sd16069,
    -16'sd16305,
    -16'sd16384,
    -16'sd16305,
    -16'sd16069,
    -16'sd15679,
    -16'sd15137,
    -16'sd14449,
    -16'sd13623,
    -16'sd12665,
    -16'sd11585,
    -16'sd10394,
    -16'sd9102,
    -16'sd7723,
    -16'sd6270,
    -16'sd4756,
    -16'sd3196,
    -16'sd1606,
    16'sd0
  };

  localparam cplx16_t TwiddleOne = '{re: 16'sd16384, im: 16'sd0};

  // control and tag at each boundary
  ctl_t [Stages+1:0] ctl;
  ctl_t [Stages-1:0] ctl_next;
  ctl_t [Stages-1:1] ctl_ahead;
  ctl_t ctl_in_q;
  ctl_t ctl_out_q;
  frame_tag_t [Stages:0] tag_q;
  lane_vec_t data_q;

  // input register, boundary 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_in_q <= '0;
    end else begin
      ctl_in_q.valid     <= lane_i.valid;
      ctl_in_q.sof       <= lane_i.valid & lane_i.sof;
      ctl_in_q.eof       <= lane_i.valid & lane_i.eof;
      ctl_in_q.beamspace <= lane_i.valid & lane_i.tag.beamspace;
      ctl_in_q.eoj       <= lane_i.eoj;
      ctl_in_q.eoj_slot  <= lane_i.eoj_slot;
    end
  end

  assign ctl[0] = ctl_in_q;

  // tags, loaded at the first sample
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else begin
      if (lane_i.valid && lane_i.sof) begin
        tag_q[0] <= lane_i.tag;
      end
      for (int s = 1; s <= Stages; s++) begin
        if (ctl[s].valid && ctl[s].sof) begin
          tag_q[s] <= tag_q[s-1];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    data_q <= lane_i.data;
  end

  // control a cycle ahead
  always_comb begin
    ctl_next[0]           = '0;
    ctl_next[0].valid     = lane_i.valid;
    ctl_next[0].sof       = lane_i.valid & lane_i.sof;
    ctl_next[0].beamspace = lane_i.valid & lane_i.tag.beamspace;
    for (int s = 1; s < Stages; s++) begin
      ctl_next[s] = ctl_ahead[s];
    end
  end

  // stage control, shared by all lanes
  logic [Stages-1:0] butterfly;
  cplx16_t [Stages-1:0] twiddle;
  logic [Stages-1:0] scale;

  for (genvar s = 1; s <= Stages; s++) begin : g_ctrl
    localparam int unsigned Delay = 2 ** (Stages - s);
    localparam int unsigned HalfBit = Stages - s;

    logic [PosWidth-1:0] in_count_q;
    logic [PosWidth-1:0] in_pos;
    logic [PosWidth-1:0] next_pos;
    logic [PosWidth-1:0] out_count_q;
    logic [PosWidth-1:0] out_pos;
    logic [TwiddleIdxWidth-1:0] twiddle_idx;
    ctl_t ctl_line_q[Delay];
    logic early_sof;
    logic early_beamspace;
    ctl_t ctl_delayed;
    ctl_t [PostStages-1:0] ctl_post_q;
    cplx16_t twiddle_q;
    logic scale_q;

    // Each lane registers its own butterfly select, so the select is formed a cycle ahead.
    assign in_pos = ctl[s-1].sof ? '0 : in_count_q;
    assign next_pos = ctl_next[s-1].sof ? '0 : in_pos + 1'b1;
    assign butterfly[s-1] = ctl_next[s-1].valid & ctl_next[s-1].beamspace & next_pos[HalfBit];

    // control follows the samples through the delay line
    assign ctl_delayed = ctl_line_q[Delay-1];

    // twiddle, also chosen a cycle ahead
    if (Delay == 1) begin : g_early_input
      assign early_sof = ctl[s-1].sof;
      assign early_beamspace = ctl[s-1].beamspace;
    end else begin : g_early_line
      assign early_sof = ctl_line_q[Delay-2].sof;
      assign early_beamspace = ctl_line_q[Delay-2].beamspace;
    end

    assign out_pos = early_sof ? '0 : out_count_q;

    if (s == 1) begin : g_index_full
      assign twiddle_idx = TwiddleIdxWidth'(out_pos[HalfBit-1:0]);
    end else if (s < Stages) begin : g_index_shift
      assign twiddle_idx = TwiddleIdxWidth'({out_pos[HalfBit-1:0], (s - 1)'(0)});
    end else begin : g_index_zero
      assign twiddle_idx = '0;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_count_q <= '0;
        out_count_q <= '0;
        ctl_line_q <= '{default: '0};
        ctl_post_q <= '0;
        twiddle_q <= TwiddleOne;
        scale_q <= 1'b0;
      end else begin
        in_count_q    <= in_pos + 1'b1;
        out_count_q   <= out_pos + 1'b1;
        ctl_line_q[0] <= ctl[s-1];
        for (int i = 1; i < Delay; i++) begin
          ctl_line_q[i] <= ctl_line_q[i-1];
        end
        ctl_post_q[0] <= ctl_delayed;
        for (int i = 1; i < PostStages; i++) begin
          ctl_post_q[i] <= ctl_post_q[i-1];
        end
        // difference outputs take the twiddle, sums and antenna samples pass at unit gain
        if (early_beamspace && out_pos[HalfBit]) begin
          twiddle_q.re <= TwiddleRe[twiddle_idx];
          twiddle_q.im <= TwiddleIm[twiddle_idx];
        end else begin
          twiddle_q <= TwiddleOne;
        end
        scale_q <= ctl_delayed.beamspace;
      end
    end

    assign twiddle[s-1] = twiddle_q;
    assign scale[s-1] = scale_q;
    assign ctl[s] = ctl_post_q[PostStages-1];
    if (s < Stages) begin : g_next
      assign ctl_ahead[s] = ctl_post_q[PostStages-2];
    end
  end

  // output boundary
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_out_q <= '0;
    end else begin
      ctl_out_q <= ctl[Stages];
    end
  end

  assign ctl[Stages+1] = ctl_out_q;

  // lanes
  lane_vec_t data_out;
  logic [Lanes-1:0][Stages:0][1:0] sat;

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    lup_fft_lane #(
      .Stages   (Stages),
      .DataWidth(DataWidth)
    ) u_lane (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .sample_i   (data_q[l]),
      .butterfly_i(butterfly),
      .twiddle_i  (twiddle),
      .scale_i    (scale),
      .sample_o   (data_out[l]),
      .sat_o      (sat[l])
    );
  end

  assign lane_o.valid    = ctl[Stages+1].valid;
  assign lane_o.sof      = ctl[Stages+1].sof;
  assign lane_o.eof      = ctl[Stages+1].eof;
  assign lane_o.tag      = tag_q[Stages];
  assign lane_o.data     = data_out;
  assign lane_o.eoj      = ctl[Stages+1].eoj;
  assign lane_o.eoj_slot = ctl[Stages+1].eoj_slot;

  // saturation counts, each stage's frame total handed on with its last sample
  logic [Stages+1:0] carry_valid;
  logic [Stages+1:0][StatIncWidth-1:0] carry;
  slot_t [Stages+1:0] carry_slot;

  assign carry_valid[0] = 1'b0;
  assign carry[0] = '0;
  assign carry_slot[0] = '0;

  for (genvar s = 1; s <= Stages + 1; s++) begin : g_count
    logic [Lanes-1:0][1:0] stage_sat;
    lane_mask_t count_mask;
    slot_t count_slot;

    always_comb begin
      for (int l = 0; l < Lanes; l++) begin
        stage_sat[l] = sat[l][s-1];
      end
    end

    // the tag register of a boundary is loaded at its first sample
    if (s <= Stages) begin : g_tag_mux
      assign count_mask = ctl[s].sof ? tag_q[s-1].lane_mask : tag_q[s].lane_mask;
      assign count_slot = ctl[s].sof ? tag_q[s-1].slot : tag_q[s].slot;
    end else begin : g_tag_out
      assign count_mask = tag_q[Stages].lane_mask;
      assign count_slot = tag_q[Stages].slot;
    end

    lup_fft_count u_count (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (ctl[s].valid),
      .sof_i        (ctl[s].sof),
      .eof_i        (ctl[s].eof),
      .lane_mask_i  (count_mask),
      .slot_i       (count_slot),
      .sat_i        (stage_sat),
      .carry_valid_i(carry_valid[s-1]),
      .carry_i      (carry[s-1]),
      .total_valid_o(carry_valid[s]),
      .total_slot_o (carry_slot[s]),
      .total_o      (carry[s])
    );
  end

  assign stat_o.valid       = carry_valid[Stages+1];
  assign stat_o.slot        = carry_slot[Stages+1];
  assign stat_o.saturations = carry[Stages+1];
  assign stat_o.floors      = '0;
  assign stat_o.gated       = '0;

  // assertions
  logic [PosWidth-1:0] frame_pos_q;
  logic in_frame_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_pos_q <= '0;
      in_frame_q  <= 1'b0;
    end else if (lane_i.valid) begin
      frame_pos_q <= lane_i.sof ? PosWidth'(1) : frame_pos_q + 1'b1;
      in_frame_q  <= !lane_i.eof;
    end
  end

  // verilog_format: off
  frame_starts_clean_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    lane_i.valid |-> lane_i.sof == !in_frame_q)
  else $error("lup_fft: sof missing at a frame start or inside a frame");

  frame_contiguous_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_frame_q |-> lane_i.valid)
  else $error("lup_fft: gap inside a frame");

  frame_length_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    lane_i.valid && !lane_i.sof |-> lane_i.eof == (frame_pos_q == PosWidth'(Antennas - 1)))
  else $error("lup_fft: frame is not %0d samples long", Antennas);

  single_sample_frame_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    lane_i.valid && lane_i.sof |-> !lane_i.eof)
  else $error("lup_fft: frame of one sample");

  tag_constant_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    lane_i.valid && !lane_i.sof |-> lane_i.tag == tag_q[0])
  else $error("lup_fft: tag changed inside a frame");

  token_alone_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    lane_i.eoj |-> !lane_i.valid)
  else $error("lup_fft: end-of-job token carries a sample");

  frame_latency_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    lane_i.valid && lane_i.sof |-> ##Latency lane_o.valid && lane_o.sof)
  else $error("lup_fft: frame did not leave after %0d cycles", Latency);

  token_latency_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    lane_i.eoj |-> ##Latency lane_o.eoj)
  else $error("lup_fft: token did not leave after %0d cycles", Latency);

  stat_after_frame_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    lane_o.valid && lane_o.eof |-> ##2 stat_o.valid)
  else $error("lup_fft: frame left without its statistics");
  // verilog_format: on

  if (!Cfg.has_fft) begin : g_bad_build
    $error("lup_fft: instanced in a build without the FFT");
  end

endmodule
