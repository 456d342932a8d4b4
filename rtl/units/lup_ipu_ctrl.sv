module lup_ipu_ctrl
  import lup_pkg::*;
  import lup_ipu_pkg::*;
#(
  parameter cfg_t Cfg = CfgFr2
) (
  input  logic                                       clk_i,
  input  logic                                       rst_ni,
  input  lane_beat_t                                 lane_i,
  input  logic         [        Bpus-1:0][Slots-1:0] held_i,
  output logic                                       in_valid_o,
  output logic                                       in_sof_o,
  output logic                                       in_eof_o,
  output frame_tag_t                                 in_tag_o,
  output logic                                       in_eoj_o,
  output slot_t                                      in_eoj_slot_o,
  output logic         [ AntIdxWidth-1:0]            row_q_o,
  output logic                                       s1_valid_o,
  output logic                                       s1_stride15_o,
  output logic                                       s1_pair_o,
  output frame_blend_t                               s1_blend_o,
  output logic                                       s2_valid_o,
  output logic                                       s3_valid_o,
  output logic                                       s3_eof_o,
  output frame_kind_e                                s3_kind_o,
  output lane_mask_t                                 s3_lane_mask_o,
  output logic                                       s4_term_valid_o,
  output logic         [UserIdxWidth-1:0]            s4_term_user_o,
  output logic                                       frame_pending_o,
  output logic                                       out_valid_o,
  output logic                                       out_sof_o,
  output logic                                       out_eof_o,
  output frame_tag_t                                 out_tag_o,
  output lane_vec_t                                  out_y_o,
  output logic                                       out_eoj_o,
  output slot_t                                      out_eoj_slot_o,
  output logic                                       soft_valid_o,
  output frame_tag_t                                 soft_tag_o,
  output lane_interp_t [       Lanes-1:0]            soft_interp_o,
  output logic         [       Slots-1:0]            busy_o
);

  localparam logic [AntIdxWidth-1:0] LastRow = AntIdxWidth'(Antennas - 1);

  // stage 0: registered lane input and sample index
  lane_beat_t in_q;
  logic [AntIdxWidth-1:0] row_q;
  logic [AntIdxWidth-1:0] row;
  logic y_frame;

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

  assign row           = in_q.sof ? '0 : row_q;
  assign y_frame       = in_q.valid && in_q.tag.kind == FrameY;

  assign in_valid_o    = in_q.valid;
  assign in_sof_o      = in_q.sof;
  assign in_eof_o      = in_q.eof;
  assign in_tag_o      = in_q.tag;
  assign in_eoj_o      = in_q.eoj;
  assign in_eoj_slot_o = in_q.eoj_slot;
  assign row_q_o       = row_q;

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

  always_comb begin
    busy = '0;
    for (int k = 0; k < Bpus; k++) begin
      busy |= held_i[k];
    end
  end

  assign busy_o = busy_q;

  // stage 1: frame configuration
  lane_beat_t s1_q;
  logic [AntIdxWidth-1:0] s1_row_q;
  logic s1_stride15_q;
  logic s1_pair_q;
  frame_blend_t s1_blend_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q          <= '0;
      s1_row_q      <= '0;
      s1_stride15_q <= 1'b0;
      s1_pair_q     <= 1'b0;
      s1_blend_q    <= '0;
    end else begin
      s1_q     <= in_q;
      s1_row_q <= row;
      if (in_q.valid && in_q.sof) begin
        s1_stride15_q <= in_q.tag.stride15;
        s1_pair_q     <= in_q.tag.pair;
        s1_blend_q    <= lane_blend(in_q.tag.stride15, in_q.tag.lane_mask);
      end
    end
  end

  assign s1_valid_o    = s1_q.valid;
  assign s1_stride15_o = s1_stride15_q;
  assign s1_pair_o     = s1_pair_q;
  assign s1_blend_o    = s1_blend_q;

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

  assign s2_valid_o     = s2_q.valid;
  assign s3_valid_o     = s3_q.valid;
  assign s3_eof_o       = s3_q.eof;
  assign s3_kind_o      = s3_q.tag.kind;
  assign s3_lane_mask_o = s3_q.tag.lane_mask;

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

  assign s4_term_valid_o = term_valid_s4_q;
  assign s4_term_user_o  = term_user_s4_q;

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

  assign out_valid_o    = out_ctl_q.valid;
  assign out_sof_o      = out_ctl_q.valid && out_ctl_q.sof;
  assign out_eof_o      = out_ctl_q.valid && out_ctl_q.eof;
  assign out_tag_o      = out_ctl_q.tag;
  assign out_y_o        = out_y_q;
  assign out_eoj_o      = out_ctl_q.eoj;
  assign out_eoj_slot_o = out_ctl_q.eoj_slot;

  // soft-input view of each Y frame: every lane's blend, taken at its last sample and shown with
  // its eof at the output
  logic frame_pending_q;
  lane_interp_t [Lanes-1:0] frame_interp_q;
  logic soft_valid_q;
  frame_tag_t soft_tag_q;
  lane_interp_t [Lanes-1:0] soft_interp_q;
  logic frame_end;
  logic soft_end;

  assign frame_end = y_frame && in_q.eof;
  assign soft_end  = s3_q.valid && s3_q.eof && s3_q.tag.kind == FrameY;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_pending_q <= 1'b0;
      soft_valid_q    <= 1'b0;
    end else begin
      if (frame_end) begin
        frame_pending_q <= 1'b1;
      end else if (soft_end) begin
        frame_pending_q <= 1'b0;
      end
      soft_valid_q <= soft_end;
    end
  end

  always_ff @(posedge clk_i) begin
    if (frame_end) begin
      frame_interp_q <= lane_interp(in_q.tag.stride15, in_q.tag.pair, in_q.tag.lane_mask);
    end
    if (soft_end) begin
      soft_tag_q    <= s3_q.tag;
      soft_interp_q <= frame_interp_q;
    end
  end

  assign frame_pending_o = frame_pending_q;
  assign soft_valid_o    = soft_valid_q;
  assign soft_tag_o      = soft_tag_q;
  assign soft_interp_o   = soft_interp_q;

  // assertions
  // verilog_format: off
  soft_with_eof_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) soft_valid_o == out_eof_o)
  else $error("lup_ipu_ctrl: soft output without the eof of a Y frame");

  frame_length_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_q.valid && in_q.eof |-> row == LastRow)
  else $error("lup_ipu_ctrl: frame not 64 samples long");

  // H frames of a build with a matrix port never take the lane path
  if (Cfg.matrix_port) begin : g_matrix_port_check
    y_frames_only_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lane_i.valid |-> lane_i.tag.kind == FrameY)
    else $error("lup_ipu_ctrl: H frame on the lane path of a build with a matrix port");
  end
  // verilog_format: on

endmodule
