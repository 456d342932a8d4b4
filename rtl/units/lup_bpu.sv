module lup_bpu
  import lup_pkg::*;
  import lup_bpu_pkg::*;
#(
  parameter cfg_t        Cfg   = CfgFr2,
  parameter int unsigned Index = 0
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  job_ctx_array_t             job_ctx_i,
  input  lane_beat_t                 lane_i,
  input  mx_beat_t                   mx_i,
  input  logic                       w_free_i,
  output bpu_out_t                   out_o,
  output logic                       done_o,
  output logic           [Slots-1:0] busy_o,
  output stat_inc_t                  stat_o
);

  // controller
  logic row_valid;
  logic row_first;
  logic row_last;
  logic [UserCntWidth-1:0] unit_columns;
  array_cmd_t cmd;
  logic h_read;
  logic [AntIdxWidth-1:0] h_addr;
  logic z_read;
  logic [AntIdxWidth-1:0] z_addr;
  logic unit_read;
  logic [UserIdxWidth-1:0] unit_addr;
  logic solving;
  logic back;
  logic done;
  logic terms_valid;

  lup_bpu_ctrl u_ctrl (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .row_valid_i  (row_valid),
    .row_first_i  (row_first),
    .row_last_i   (row_last),
    .w_free_i     (w_free_i),
    .terms_valid_i(terms_valid),
    .units_i      (unit_columns),
    .cmd_o        (cmd),
    .h_read_o     (h_read),
    .h_addr_o     (h_addr),
    .z_read_o     (z_read),
    .z_addr_o     (z_addr),
    .unit_read_o  (unit_read),
    .unit_addr_o  (unit_addr),
    .solve_o      (solving),
    .back_o       (back),
    .done_o       (done)
  );

  // H intake, RAMs, skew, injection, deskew and outputs
  logic [Users-1:0] column_active;
  load_vec_t loading;
  logic [UserCntWidth-1:0] users;
  user_vec_t gram_row;
  logic [Users-1:0] inj_valid;
  acc_vec_t inj;
  logic [Users-1:0] diag_valid;
  user_vec_t diag_out;
  logic [SatCountWidth-1:0] array_sat;
  logic [UserCntWidth-1:0] array_floors;
  floor_vec_t floor_add;
  logic [Users-1:0] user_active;
  logic w_row;
  logic w_first;
  logic w_last;
  user_vec_t solved_row;
  user_vec_t h_rdata;
  logic soft_job;
  logic [NoiseWidth-1:0] noise;
  logic unit_row;
  logic [UserIdxWidth-1:0] unit_index;
  logic unit_last;
  logic [Users-1:0] user_floored;
  user_terms_t terms;
  logic [UserCntWidth:0] bias_sat;
  logic out_row_valid;
  user_vec_t out_row;
  logic out_terms_valid;
  user_terms_t out_terms;
  slot_t slot;
  group_t group;
  set_t set;

  lup_bpu_feed #(
    .Cfg  (Cfg),
    .Index(Index)
  ) u_feed (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .job_ctx_i        (job_ctx_i),
    .lane_i           (lane_i),
    .mx_i             (mx_i),
    .row_valid_o      (row_valid),
    .row_first_o      (row_first),
    .row_last_o       (row_last),
    .units_o          (unit_columns),
    .h_read_i         (h_read),
    .h_addr_i         (h_addr),
    .z_read_i         (z_read),
    .z_addr_i         (z_addr),
    .unit_read_i      (unit_read),
    .unit_addr_i      (unit_addr),
    .solve_i          (solving),
    .back_i           (back),
    .done_i           (done),
    .active_o         (column_active),
    .loading_o        (loading),
    .users_o          (users),
    .h_row_o          (gram_row),
    .inj_valid_o      (inj_valid),
    .inj_o            (inj),
    .out_valid_i      (diag_valid),
    .out_i            (diag_out),
    .sat_count_i      (array_sat),
    .floor_count_i    (array_floors),
    .floor_add_i      (floor_add),
    .user_active_o    (user_active),
    .w_valid_o        (w_row),
    .w_first_o        (w_first),
    .w_last_o         (w_last),
    .w_o              (solved_row),
    .h_o              (h_rdata),
    .soft_o           (soft_job),
    .noise_o          (noise),
    .unit_valid_o     (unit_row),
    .unit_index_o     (unit_index),
    .unit_last_o      (unit_last),
    .floored_o        (user_floored),
    .terms_valid_i    (terms_valid),
    .terms_i          (terms),
    .bias_sat_i       (bias_sat),
    .out_row_valid_o  (out_row_valid),
    .out_row_o        (out_row),
    .out_terms_valid_o(out_terms_valid),
    .out_terms_o      (out_terms),
    .slot_o           (slot),
    .group_o          (group),
    .set_o            (set),
    .done_o           (done_o),
    .busy_o           (busy_o),
    .stat_o           (stat_o)
  );

  // array
  power_vec_t unit_power;

  lup_bpu_array u_array (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cmd_i        (cmd),
    .active_i     (column_active),
    .loading_i    (loading),
    .users_i      (users),
    .h_row_i      (gram_row),
    .inj_valid_i  (inj_valid),
    .inj_i        (inj),
    .out_valid_o  (diag_valid),
    .out_o        (diag_out),
    .sat_count_o  (array_sat),
    .floor_count_o(array_floors),
    .floor_add_o  (floor_add),
    .power_o      (unit_power)
  );

  // bias engine: the antenna rows' W, then the unit columns' T
  soft_terms_t soft_terms;

  lup_bias_engine u_bias (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .active_i       (user_active),
    .column_active_i(column_active),
    .row_valid_i    (w_row),
    .row_first_i    (w_first),
    .row_last_i     (w_last),
    .w_i            (solved_row),
    .h_i            (h_rdata),
    .soft_i         (soft_job),
    .noise_i        (noise),
    .unit_valid_i   (unit_row),
    .unit_index_i   (unit_index),
    .unit_last_i    (unit_last),
    .power_i        (unit_power),
    .floored_i      (user_floored),
    .terms_valid_o  (terms_valid),
    .terms_o        (terms),
    .soft_terms_o   (soft_terms),
    .sat_count_o    (bias_sat)
  );

  // outputs
  assign out_o = '{
          row_valid: out_row_valid,
          row: out_row,
          terms_valid: out_terms_valid,
          terms: out_terms,
          soft_terms: soft_terms,
          slot: slot,
          group: group,
          set: set
      };

endmodule
