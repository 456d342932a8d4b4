module lup_llr_soft
  import lup_pkg::*;
#(
  parameter int unsigned Steps = WalkSteps
) (
  input  logic                                           clk_i,
  input  logic                                           rst_ni,
  input  pic_out_t                                       pic_i,
  output logic       [UserIdxWidth-1:0]                  x_user_o,
  input  cplx16_t    [       Lanes-1:0]                  x_i,
  input  logic       [       Lanes-1:0][SinrMuWidth-1:0] mu_i,
  input  lane_mask_t                                     lane_mask_i,
  input  logic       [UserIdxWidth-1:0]                  user_i,
  output cplx16_t    [       Lanes-1:0]                  xs_o,
  output logic       [       Lanes-1:0][            1:0] xs_sat_o,
  output logic       [       Lanes-1:0][  SinrWidth-1:0] sinr_o
);

  localparam int unsigned DiffWidth = CancelWidth + 1;
  // xs is formed a cycle after the beat and is kept the Lead cycles to the
  // walk's load of its user.
  localparam int unsigned Lead = PicDelay - PicOutOffset;
  localparam int unsigned RingEntries = 2 ** $clog2((Lead + Steps - 1) / Steps);
  localparam int unsigned EntryIdxWidth = RingEntries > 1 ? $clog2(RingEntries) : 1;
  localparam int unsigned SinrStages = 11;

  typedef struct packed {
    logic [1:0] sat;
    cplx16_t    xs;
  } xs_entry_t;

  if (PicOutOffset + SinrStages >= PicDelay + 1 || Steps < 2) begin : g_bad_timing
    $error("lup_llr_soft: the per-element SINR must be ready before the walk loads its user");
  end

  function automatic logic signed [EqOutWidth-1:0] saturate(logic signed [DiffWidth-1:0] value,
                                                            output logic saturated);
    saturated = 1'b1;
    if (value > DiffWidth'((2 ** (EqOutWidth - 1)) - 1)) begin
      return EqOutWidth'((2 ** (EqOutWidth - 1)) - 1);
    end
    if (value < -DiffWidth'(2 ** (EqOutWidth - 1))) begin
      return EqOutWidth'(-(2 ** (EqOutWidth - 1)));
    end
    saturated = 1'b0;
    return value[EqOutWidth-1:0];
  endfunction

  // The cancellation term is registered first, because the beat's user
  // selects x in every lane.
  logic beat_valid_q;
  logic [UserIdxWidth-1:0] beat_user_q;
  cancel_t [Lanes-1:0] cancel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      beat_user_q  <= '0;
    end else begin
      beat_valid_q <= pic_i.valid;
      beat_user_q  <= pic_i.user;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pic_i.valid) begin
      cancel_q <= pic_i.cancel;
    end
  end

  assign x_user_o = beat_user_q;

  // xs of the last users, by user number
  logic [EntryIdxWidth-1:0] wr_idx;
  logic [EntryIdxWidth-1:0] rd_idx;
  xs_entry_t [RingEntries-1:0][Lanes-1:0] ring_q;

  assign wr_idx = EntryIdxWidth'(beat_user_q);
  assign rd_idx = EntryIdxWidth'(user_i);

  always_ff @(posedge clk_i) begin
    if (beat_valid_q) begin
      for (int l = 0; l < Lanes; l++) begin
        logic signed [DiffWidth-1:0] diff_re;
        logic signed [DiffWidth-1:0] diff_im;
        logic sat_re;
        logic sat_im;
        diff_re = DiffWidth'(x_i[l].re) - DiffWidth'(cancel_q[l].re);
        diff_im = DiffWidth'(x_i[l].im) - DiffWidth'(cancel_q[l].im);
        ring_q[wr_idx][l].xs.re <= saturate(diff_re, sat_re);
        ring_q[wr_idx][l].xs.im <= saturate(diff_im, sat_im);
        ring_q[wr_idx][l].sat   <= {sat_re, sat_im};
      end
    end
  end

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      xs_o[l]     = ring_q[rd_idx][l].xs;
      xs_sat_o[l] = ring_q[rd_idx][l].sat;
    end
  end

  // per-element SINR, held from its last stage until the walk loads the user
  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    logic sinr_valid;
    logic [SinrWidth-1:0] sinr;
    logic [SinrWidth-1:0] sinr_q;

    lup_llr_sinr u_sinr (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(pic_i.valid && lane_mask_i[l]),
      .npi_i  (pic_i.npi[l]),
      .mu_i   (mu_i[l]),
      .valid_o(sinr_valid),
      .sinr_o (sinr)
    );

    always_ff @(posedge clk_i) begin
      if (sinr_valid) begin
        sinr_q <= sinr;
      end
    end

    assign sinr_o[l] = sinr_q;
  end

  logic unused_beat;
  assign unused_beat = ^{pic_i.slot, pic_i.user, user_i, beat_user_q};

endmodule
