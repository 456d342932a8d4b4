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

  // shared pipeline control
  logic in_valid;
  logic in_sof;
  logic in_eof;
  frame_tag_t in_tag;
  logic in_eoj;
  slot_t in_eoj_slot;
  logic [AntIdxWidth-1:0] row_q;
  logic s1_valid;
  logic s1_stride15;
  logic s1_pair;
  frame_blend_t s1_blend;
  logic s2_valid;
  logic s3_valid;
  logic s3_eof;
  frame_kind_e s3_kind;
  lane_mask_t s3_lane_mask;
  logic s4_term_valid;
  logic [UserIdxWidth-1:0] s4_term_user;
  logic frame_pending;
  logic [Bpus-1:0][Slots-1:0] held;

  lup_ipu_ctrl #(
    .Cfg(Cfg)
  ) u_ctrl (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .lane_i         (lane_i),
    .held_i         (held),
    .in_valid_o     (in_valid),
    .in_sof_o       (in_sof),
    .in_eof_o       (in_eof),
    .in_tag_o       (in_tag),
    .in_eoj_o       (in_eoj),
    .in_eoj_slot_o  (in_eoj_slot),
    .row_q_o        (row_q),
    .s1_valid_o     (s1_valid),
    .s1_stride15_o  (s1_stride15),
    .s1_pair_o      (s1_pair),
    .s1_blend_o     (s1_blend),
    .s2_valid_o     (s2_valid),
    .s3_valid_o     (s3_valid),
    .s3_eof_o       (s3_eof),
    .s3_kind_o      (s3_kind),
    .s3_lane_mask_o (s3_lane_mask),
    .s4_term_valid_o(s4_term_valid),
    .s4_term_user_o (s4_term_user),
    .frame_pending_o(frame_pending),
    .out_valid_o    (out_o.valid),
    .out_sof_o      (out_o.sof),
    .out_eof_o      (out_o.eof),
    .out_tag_o      (out_o.tag),
    .out_y_o        (out_o.y),
    .out_eoj_o      (out_o.eoj),
    .out_eoj_slot_o (out_o.eoj_slot),
    .soft_valid_o   (soft_o.valid),
    .soft_tag_o     (soft_o.tag),
    .soft_interp_o  (soft_o.interp),
    .busy_o         (busy_o)
  );

  // matrix halves and terms of each basepoint unit
  user_vec_t [Bpus-1:0] unit_row;
  term_t [Bpus-1:0] unit_term;
  soft_store_t [Bpus-1:0] unit_soft;

  for (genvar k = 0; k < Bpus; k++) begin : g_unit
    lup_ipu_store u_store (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .kill_i         (kill_i),
      .unit_i         (unit_idx_t'(k)),
      .bpu_i          (bpu_i[k]),
      .in_valid_i     (in_valid),
      .in_sof_i       (in_sof),
      .in_eof_i       (in_eof),
      .in_tag_i       (in_tag),
      .in_eoj_i       (in_eoj),
      .in_eoj_slot_i  (in_eoj_slot),
      .row_q_i        (row_q),
      .s3_valid_i     (s3_valid),
      .s3_eof_i       (s3_eof),
      .s3_kind_i      (s3_kind),
      .frame_pending_i(frame_pending),
      .w_free_o       (w_free_o[k]),
      .half_ready_o   (half_ready_o[k]),
      .held_o         (held[k]),
      .row_o          (unit_row[k]),
      .term_o         (unit_term[k]),
      .soft_o         (unit_soft[k])
    );

    assign soft_o.terms[k] = soft_unpack(unit_soft[k]);
  end

  // lane datapath
  lup_ipu_lane u_lane (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .s1_valid_i     (s1_valid),
    .s1_stride15_i  (s1_stride15),
    .s1_pair_i      (s1_pair),
    .s1_blend_i     (s1_blend),
    .s1_rows_i      (unit_row),
    .s1_terms_i     (unit_term),
    .s2_valid_i     (s2_valid),
    .s3_valid_i     (s3_valid),
    .s3_eof_i       (s3_eof),
    .s3_lane_mask_i (s3_lane_mask),
    .s4_term_valid_i(s4_term_valid),
    .s4_term_user_i (s4_term_user),
    .s4_lane_mask_i (out_o.tag.lane_mask),
    .w_o            (out_o.w),
    .terms_o        (out_o.terms)
  );

  // assertions
  // verilog_format: off
  for (genvar k = 0; k < Bpus; k++) begin : g_busy_check
    busy_after_half_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      held[k] != '0 |=> (busy_o & $past(held[k])) == $past(held[k]))
    else $error("lup_ipu: slot of a held half of unit %0d not shown busy", k);
  end
  // verilog_format: on

endmodule
