module lup_lane_feeder_prior
  import lup_pkg::*;
#(
  parameter cfg_t Cfg = CfgFr2
) (
  input  logic                                        clk_i,
  input  logic                                        rst_ni,
  input  logic                                        wr_valid_i,
  input  logic        [LaneIdxWidth-1:0]              wr_user_i,
  input  logic        [ RdDataWidth-1:0]              wr_data_i,
  input  logic        [       Users-1:0][QmWidth-1:0] wr_qm_i,
  input  logic                                        start_i,
  input  logic                                        start_soft_i,
  input  logic        [UserCntWidth-1:0]              start_users_i,
  input  logic        [       Users-1:0][QmWidth-1:0] start_qm_i,
  input  logic                                        beat_valid_i,
  input  logic                                        beat_sof_i,
  input  logic                                        beat_eof_i,
  input  frame_tag_t                                  beat_tag_i,
  output prior_beat_t                                 prior_o
);

  localparam int unsigned FieldBytes = 8;
  localparam int unsigned FieldWidth = FieldBytes * PriorWidth;
  localparam int unsigned StepBytes = PriorBytesPerCycle;
  localparam int unsigned Delay = Cfg.has_fft ? FftLatency : 0;

  typedef logic [FieldWidth-1:0] field_t;
  typedef field_t [Users-1:0] lane_fields_t;

  // the Q bytes of lane l sit at byte l * Q of a user's prior word
  function automatic field_t window(logic [RdDataWidth-1:0] word, int unsigned lane,
                                    logic [QmWidth-1:0] qm);
    unique case (qm)
      QmWidth'(2): return word[PriorWidth*2*lane+:FieldWidth];
      QmWidth'(4): return word[PriorWidth*4*lane+:FieldWidth];
      QmWidth'(6): return word[PriorWidth*6*lane+:FieldWidth];
      default: begin
        return word[PriorWidth*8*lane+:FieldWidth];
      end
    endcase
  endfunction

  // fields of the next frame, written as its prior words are read
  lane_fields_t [Lanes-1:0] pending_q;

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < Lanes; l++) begin
      for (int u = 0; u < Users; u++) begin
        if (wr_valid_i && wr_user_i == LaneIdxWidth'(u)) begin
          pending_q[l][u] <= window(wr_data_i, l, wr_qm_i[u]);
        end
      end
    end
  end

  // fields of the frame on the lanes, user 0 in front, stepped as bytes leave
  lane_fields_t [Lanes-1:0] field_q;
  logic [Users-1:0][QmWidth-1:0] qm_q;
  logic [QmWidth-1:0] left_bytes_q;
  logic [UserCntWidth-1:0] left_users_q;
  logic user_ends;

  assign user_ends = left_bytes_q <= QmWidth'(StepBytes);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qm_q <= '0;
      left_bytes_q <= '0;
      left_users_q <= '0;
    end else if (start_i) begin
      qm_q <= start_qm_i;
      left_bytes_q <= start_qm_i[0];
      left_users_q <= start_soft_i ? start_users_i : '0;
    end else if (beat_valid_i && left_users_q != '0) begin
      if (user_ends) begin
        qm_q <= qm_q >> QmWidth;
        left_bytes_q <= qm_q[1];
        left_users_q <= left_users_q - 1'b1;
      end else begin
        left_bytes_q <= left_bytes_q - QmWidth'(StepBytes);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      field_q <= pending_q;
    end else if (beat_valid_i && left_users_q != '0) begin
      for (int l = 0; l < Lanes; l++) begin
        if (user_ends) begin
          field_q[l] <= field_q[l] >> FieldWidth;
        end else begin
          field_q[l][0] <= field_q[l][0] >> (PriorWidth * StepBytes);
        end
      end
    end
  end

  // bytes of the cycle, zero past the sequence and outside the lane mask
  prior_lane_t [Lanes-1:0] bytes;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      bytes[l] = '0;
      if (beat_valid_i && left_users_q != '0 && beat_tag_i.lane_mask[l]) begin
        bytes[l] = field_q[l][0][PriorWidth*StepBytes-1:0];
      end
    end
  end

  // the slot, lane mask and option are read here, the kind in an assertion
  logic unused_tag;
  assign unused_tag = ^beat_tag_i;

  prior_beat_t beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else begin
      beat_q.valid <= beat_valid_i;
      beat_q.sof <= beat_sof_i;
      beat_q.eof <= beat_eof_i;
      beat_q.slot <= beat_valid_i ? beat_tag_i.slot : '0;
      beat_q.soft_input <= beat_valid_i && beat_tag_i.soft_input;
      beat_q.bytes <= bytes;
    end
  end

  // in step with the lane beats behind the FFT
  logic delayed_valid;
  prior_beat_t delayed;

  lup_delay #(
    .Depth (Delay),
    .data_t(prior_beat_t)
  ) u_delay (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(beat_q.valid),
    .data_i (beat_q),
    .valid_o(delayed_valid),
    .data_o (delayed)
  );

  assign prior_o = delayed_valid ? delayed : '0;

  // assertions
  // verilog_format: off
  start_outside_frame_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> !beat_valid_i || beat_eof_i)
  else $error("prior fields replaced during a frame");

  sequence_fits_frame_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_eof_i |-> left_users_q == '0 || (left_users_q == UserCntWidth'(1) && user_ends))
  else $error("prior bytes of a frame left over at its end");

  soft_frame_is_y_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_i && left_users_q != '0 |-> beat_tag_i.kind == FrameY && beat_tag_i.soft_input)
  else $error("prior bytes on a frame without soft input");
  // verilog_format: on

endmodule
