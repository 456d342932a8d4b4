module lup_ipu_l16
  import lup_pkg::*;
(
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

  lup_ipu #(
    .Cfg(CfgL16)
  ) u_ipu (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .kill_i      (kill_i),
    .lane_i      (lane_i),
    .bpu_i       (bpu_i),
    .w_free_o    (w_free_o),
    .half_ready_o(half_ready_o),
    .out_o       (out_o),
    .soft_o      (soft_o),
    .busy_o      (busy_o)
  );

endmodule
