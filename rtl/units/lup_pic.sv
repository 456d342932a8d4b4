module lup_pic
  import lup_pkg::*;
#(
  parameter cfg_t Cfg = CfgFr2
) (
  input  logic           clk_i,
  input  logic           rst_ni,
  input  job_ctx_array_t job_ctx_i,
  input  prior_beat_t    prior_i,
  input  ipu_soft_t      soft_i,
  input  eq_out_t        eq_i,
  output pic_out_t       pic_o
);

  localparam int unsigned GroupSize = Users / WalkSteps;

  // gather, term banks, walk and beat tags
  logic map_valid;
  logic [QmWidth-1:0] map_bits;
  logic [Lanes-1:0][SymbolBits-1:0][PriorWidth-1:0] map_prior;
  logic write_valid;
  logic write_bank;
  logic [UserIdxWidth-1:0] write_user;
  logic step_valid;
  logic step_first;
  logic step_last;
  logic [UserIdxWidth-1:0] step_user;
  logic [UserCntWidth-1:0] step_users;
  logic [UserIdxWidth-1:0] step_group;
  logic step_bank;
  lane_mask_t lane_valid;
  lane_interp_t [Lanes-1:0] lane_interp;
  t_entry_t [Bpus-1:0][GroupSize-1:0] unit_t;
  logic [Bpus-1:0][NoiseTermWidth-1:0] unit_n;
  logic beat_valid;
  slot_t beat_slot;
  logic [UserIdxWidth-1:0] beat_user;

  lup_pic_walk #(
    .Cfg(Cfg)
  ) u_walk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .job_ctx_i    (job_ctx_i),
    .prior_i      (prior_i),
    .soft_i       (soft_i),
    .eq_done_i    (eq_i.done),
    .eq_tag_i     (eq_i.tag),
    .map_valid_o  (map_valid),
    .map_bits_o   (map_bits),
    .map_prior_o  (map_prior),
    .write_valid_o(write_valid),
    .write_bank_o (write_bank),
    .write_user_o (write_user),
    .step_valid_o (step_valid),
    .step_first_o (step_first),
    .step_last_o  (step_last),
    .step_user_o  (step_user),
    .step_users_o (step_users),
    .step_group_o (step_group),
    .step_bank_o  (step_bank),
    .lane_valid_o (lane_valid),
    .interp_o     (lane_interp),
    .unit_t_o     (unit_t),
    .unit_n_o     (unit_n),
    .beat_valid_o (beat_valid),
    .beat_slot_o  (beat_slot),
    .beat_user_o  (beat_user)
  );

  // lanes
  logic [Lanes-1:0] lane_out_valid;
  cancel_t [Lanes-1:0] lane_cancel;
  logic [Lanes-1:0][NpiWidth-1:0] lane_npi;

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    lup_pic_lane u_lane (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .map_valid_i  (map_valid),
      .map_bits_i   (map_bits),
      .map_prior_i  (map_prior[l]),
      .write_valid_i(write_valid),
      .write_bank_i (write_bank),
      .write_user_i (write_user),
      .step_valid_i (step_valid),
      .step_first_i (step_first),
      .step_last_i  (step_last),
      .step_user_i  (step_user),
      .step_users_i (step_users),
      .step_group_i (step_group),
      .step_bank_i  (step_bank),
      .lane_valid_i (lane_valid[l]),
      .interp_i     (lane_interp[l]),
      .unit_t_i     (unit_t),
      .unit_n_i     (unit_n),
      .valid_o      (lane_out_valid[l]),
      .cancel_o     (lane_cancel[l]),
      .npi_o        (lane_npi[l])
    );
  end

  assign pic_o.valid  = beat_valid;
  assign pic_o.slot   = beat_slot;
  assign pic_o.user   = beat_user;
  assign pic_o.cancel = lane_cancel;
  assign pic_o.npi    = lane_npi;

  logic unused_inputs;
  assign unused_inputs = ^{eq_i.x, eq_i.terms, eq_i.eoj, eq_i.eoj_slot};

  // assertions
`ifndef SYNTHESIS
  // verilog_format: off
  beat_with_lanes_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    lane_out_valid == {Lanes{beat_valid}})
  else $error("lup_pic: lanes and beat out of step");
  // verilog_format: on
`endif

endmodule
