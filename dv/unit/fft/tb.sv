module tb;
  import lup_pkg::*;

  localparam cfg_t Cfg = CfgFr2;
  localparam int FrameBeats = Antennas;
  localparam int Latency = 89;
  localparam int NumFrames = 400;
  localparam int TimeoutCycles = 200000;

  typedef enum int {
    DataSmall,
    DataFull,
    DataLoud,
    DataConstant,
    DataZero,
    DataKinds
  } data_kind_e;

  typedef struct {
    bit         beamspace;
    slot_t      slot;
    frame_tag_t tag;
    shortint    xr[Lanes][FrameBeats];
    shortint    xi[Lanes][FrameBeats];
  } frame_t;

  typedef struct {
    bit         is_token;
    slot_t      slot;
    frame_tag_t tag;
    shortint    yr[Lanes][FrameBeats];
    shortint    yi[Lanes][FrameBeats];
    int         sat;
    longint     issue_cycle;
  } expect_t;

  typedef struct {
    slot_t slot;
    int    saturations;
  } stat_expect_t;

  `include "unit_bench.svh"

  lane_beat_t lane_in;
  lane_beat_t lane_out;
  stat_inc_t  stat;

  lup_fft #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i (clk),
    .rst_ni(rst_n),
    .lane_i(lane_in),
    .lane_o(lane_out),
    .stat_o(stat)
  );

  lup_model_pkg::lup_ref_model model;
  expect_t expected[$];
  stat_expect_t stat_expected[$];
  int frames_checked;
  int tokens_checked;
  int stats_checked;
  longint total_saturations;
  int beamspace_frames;
  int saturating_frames;
  int back_to_back;

  function automatic shortint sample (data_kind_e kind, int base);
    case (kind)
      DataSmall: return shortint'(int'($urandom_range(2047, 0)) - 1024);
      DataFull: return shortint'($urandom());
      DataLoud: begin
        int magnitude = int'($urandom_range(32767, 16384));
        return shortint'($urandom_range(1, 0) ? magnitude : -magnitude - 1);
      end
      DataConstant: return shortint'(base);
      default: return 16'sd0;
    endcase
  endfunction

  function automatic lane_mask_t random_mask();
    case (pick(
        6
    ))
      0: return 16'h000f;
      1: return 16'h00ff;
      2: return 16'h0fff;
      3: return lane_mask_t'($urandom());
      default: return 16'hffff;
    endcase
  endfunction

  function automatic void make_frame(output frame_t frame);
    data_kind_e kind = data_kind_e'(pick(DataKinds));
    int base_re = $urandom_range(1, 0) ? 32767 : -32768;
    int base_im = $urandom_range(1, 0) ? 32767 : -32768;
    frame.beamspace = ($urandom_range(3, 0) != 0);
    frame.slot = slot_t'($urandom());
    frame.tag = frame_tag_t'({$urandom(), $urandom()});
    frame.tag.slot = frame.slot;
    frame.tag.beamspace = frame.beamspace;
    frame.tag.lane_mask = random_mask();
    for (int l = 0; l < Lanes; l++) begin
      for (int b = 0; b < FrameBeats; b++) begin
        frame.xr[l][b] = sample (kind, base_re);
        frame.xi[l][b] = sample (kind, base_im);
      end
    end
  endfunction

  // reference results of one frame
  function automatic void predict(input frame_t frame, input longint issue_cycle);
    expect_t e;
    int frame_sat = 0;
    e.is_token = 1'b0;
    e.slot = frame.slot;
    e.tag = frame.tag;
    e.issue_cycle = issue_cycle;
    for (int l = 0; l < Lanes; l++) begin
      shortint xr[Antennas];
      shortint xi[Antennas];
      shortint yr[Antennas];
      shortint yi[Antennas];
      int sat;
      for (int b = 0; b < FrameBeats; b++) begin
        xr[b] = frame.xr[l][b];
        xi[b] = frame.xi[l][b];
      end
      model.fft64(frame.beamspace, xr, xi, yr, yi, sat);
      for (int k = 0; k < FrameBeats; k++) begin
        e.yr[l][k] = yr[k];
        e.yi[l][k] = yi[k];
      end
      if (frame.tag.lane_mask[l]) frame_sat += sat;
    end
    e.sat = frame_sat;
    expected.push_back(e);
    stat_expected.push_back('{slot: frame.slot, saturations: frame_sat});
    total_saturations += frame_sat;
    if (frame.beamspace) beamspace_frames++;
    if (frame_sat != 0) saturating_frames++;
  endfunction

  // the driver runs before the cycle counter updates, so a beat set now is sampled at cycle + 1
  task automatic idle_cycle(bit token, slot_t token_slot);
    lane_in <= '0;
    lane_in.data <= lane_vec_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    lane_in.eoj <= token;
    lane_in.eoj_slot <= token_slot;
    if (token) begin
      expect_t e;
      e.is_token = 1'b1;
      e.slot = token_slot;
      e.issue_cycle = cycle + 1;
      expected.push_back(e);
    end
    @(posedge clk);
  endtask

  task automatic drive_frame(frame_t frame);
    predict(frame, cycle + 1);
    for (int b = 0; b < FrameBeats; b++) begin
      lane_beat_t beat;
      beat = '0;
      beat.valid = 1'b1;
      beat.sof = (b == 0);
      beat.eof = (b == FrameBeats - 1);
      beat.tag = frame.tag;
      for (int l = 0; l < Lanes; l++) begin
        beat.data[l].re = frame.xr[l][b];
        beat.data[l].im = frame.xi[l][b];
      end
      lane_in <= beat;
      @(posedge clk);
    end
  endtask

  // stimulus
  initial begin
    start_bench();
    model   = new(1'b0);
    lane_in = '0;
    apply_reset();

    for (int f = 0; f < NumFrames; f++) begin
      frame_t frame;
      int gap;
      make_frame(frame);
      case (pick(
          4
      ))
        0, 1: gap = 0;
        2: gap = pick(8);
        default: gap = pick(150);
      endcase
      if (gap == 0) back_to_back++;
      for (int g = 0; g < gap; g++) begin
        idle_cycle(pick(6) == 0, slot_t'($urandom()));
      end
      drive_frame(frame);
    end
    for (int g = 0; g < 4; g++) idle_cycle(1'b1, slot_t'(g));
    for (int g = 0; g < 2 * Latency; g++) idle_cycle(1'b0, '0);
  end

  // output check
  int out_beat;

  always @(posedge clk) begin
    if (rst_n) begin
      if (lane_out.eoj) begin
        if (lane_out.valid) begin
          $error("token in a cycle with a valid sample");
          errors++;
        end
        if (expected.size() == 0 || !expected[0].is_token) begin
          $error("unexpected token at cycle %0d", cycle);
          errors++;
        end else begin
          if (lane_out.eoj_slot != expected[0].slot) begin
            $error("token slot %0d, expected %0d", lane_out.eoj_slot, expected[0].slot);
            errors++;
          end
          if (cycle - expected[0].issue_cycle != Latency) begin
            $error("token latency %0d, expected %0d", cycle - expected[0].issue_cycle, Latency);
            errors++;
          end
          void'(expected.pop_front());
          tokens_checked++;
        end
      end

      if (lane_out.valid) begin
        if (expected.size() == 0 || expected[0].is_token) begin
          $error("unexpected sample at cycle %0d", cycle);
          errors++;
        end else begin
          if (out_beat == 0 && cycle - expected[0].issue_cycle != Latency) begin
            $error("frame latency %0d, expected %0d", cycle - expected[0].issue_cycle, Latency);
            errors++;
          end
          if (lane_out.sof != (out_beat == 0) || lane_out.eof != (out_beat == FrameBeats - 1)) begin
            $error("frame markers wrong at beat %0d", out_beat);
            errors++;
          end
          if (lane_out.tag != expected[0].tag) begin
            $error("tag %h, expected %h at beat %0d", lane_out.tag, expected[0].tag, out_beat);
            errors++;
          end
          for (int l = 0; l < Lanes; l++) begin
            if (lane_out.data[l].re != expected[0].yr[l][out_beat] ||
                lane_out.data[l].im != expected[0].yi[l][out_beat]) begin
              if (errors < 20) begin
                $error("lane %0d beat %0d: got (%0d, %0d), expected (%0d, %0d)", l, out_beat,
                       lane_out.data[l].re, lane_out.data[l].im, expected[0].yr[l][out_beat],
                       expected[0].yi[l][out_beat]);
              end
              errors++;
            end
          end
          out_beat++;
          if (out_beat == FrameBeats) begin
            out_beat = 0;
            void'(expected.pop_front());
            frames_checked++;
          end
        end
      end else if (out_beat != 0) begin
        $error("gap inside an output frame");
        errors++;
      end

      if (stat.valid) begin
        if (stat_expected.size() == 0) begin
          $error("unexpected statistics");
          errors++;
        end else begin
          if (stat.slot != stat_expected[0].slot ||
              int'(stat.saturations) != stat_expected[0].saturations) begin
            $error("saturations %0d for slot %0d, expected %0d for slot %0d", stat.saturations,
                   stat.slot, stat_expected[0].saturations, stat_expected[0].slot);
            errors++;
          end
          void'(stat_expected.pop_front());
          stats_checked++;
        end
        if (stat.floors != '0 || stat.gated != '0) begin
          $error("floors or gated counts from the FFT");
          errors++;
        end
      end
    end
  end

  // end of test
  initial begin
    out_beat = 0;
    frames_checked = 0;
    tokens_checked = 0;
    stats_checked = 0;
    total_saturations = 0;
    beamspace_frames = 0;
    saturating_frames = 0;
    back_to_back = 0;
    wait (rst_n === 1'b1);
    while (cycle < TimeoutCycles &&
           !(frames_checked == NumFrames && expected.size() == 0 && stat_expected.size() == 0)) begin
      @(posedge clk);
    end
    repeat (10) @(posedge clk);
    if (frames_checked != NumFrames || expected.size() != 0 || stat_expected.size() != 0) begin
      $error("timeout: %0d of %0d frames, %0d results and %0d statistics outstanding",
             frames_checked, NumFrames, expected.size(), stat_expected.size());
      errors++;
    end
    if (saturating_frames == 0 || beamspace_frames == 0 || back_to_back == 0) begin
      $error("stimulus missed a case: %0d saturating, %0d beamspace, %0d back to back",
             saturating_frames, beamspace_frames, back_to_back);
      errors++;
    end
    $display("frames %0d (beamspace %0d, saturating %0d, back to back %0d), tokens %0d",
             frames_checked, beamspace_frames, saturating_frames, back_to_back, tokens_checked);
    $display("statistics %0d, saturations %0d, latency %0d cycles", stats_checked,
             total_saturations, Latency);
    finish_test();
  end

endmodule
