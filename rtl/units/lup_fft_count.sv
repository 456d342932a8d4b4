module lup_fft_count
  import lup_pkg::*;
(
  input  logic                               clk_i,
  input  logic                               rst_ni,
  input  logic                               valid_i,
  input  logic                               sof_i,
  input  logic                               eof_i,
  input  lane_mask_t                         lane_mask_i,
  input  slot_t                              slot_i,
  input  logic       [       Lanes-1:0][1:0] sat_i,
  input  logic                               carry_valid_i,
  input  logic       [StatIncWidth-1:0]      carry_i,
  output logic                               total_valid_o,
  output slot_t                              total_slot_o,
  output logic       [StatIncWidth-1:0]      total_o
);

  localparam int unsigned CycleWidth = $clog2(2 * Lanes + 1);

  // masked events of one cycle
  logic valid_q;
  logic sof_q;
  logic eof_q;
  slot_t slot_q;
  logic [CycleWidth-1:0] count_q;
  logic [Lanes-1:0][1:0] masked;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      masked[l] = lane_mask_i[l] ? sat_i[l] : 2'b00;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      sof_q   <= 1'b0;
      eof_q   <= 1'b0;
      slot_q  <= '0;
      count_q <= '0;
    end else begin
      valid_q <= valid_i;
      sof_q   <= valid_i & sof_i;
      eof_q   <= valid_i & eof_i;
      count_q <= valid_i ? CycleWidth'($countones(masked)) : '0;
      if (valid_i && sof_i) begin
        slot_q <= slot_i;
      end
    end
  end

  // frame total, with the total of the stage before added once
  logic [StatIncWidth-1:0] acc_q;
  logic [StatIncWidth-1:0] acc_next;

  assign acc_next = (sof_q ? '0 : acc_q) + StatIncWidth'(count_q) + (carry_valid_i ? carry_i : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q         <= '0;
      total_valid_o <= 1'b0;
      total_slot_o  <= '0;
      total_o       <= '0;
    end else begin
      total_valid_o <= eof_q;
      if (valid_q) begin
        acc_q <= acc_next;
      end
      if (eof_q) begin
        total_slot_o <= slot_q;
        total_o      <= acc_next;
      end
    end
  end

  // assertions
  // verilog_format: off
  carry_inside_frame_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    carry_valid_i |-> valid_q && !sof_q)
  else $error("lup_fft_count: total of the stage before arrived outside a frame");

  frame_contiguous_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q && !eof_q |=> valid_q && !sof_q)
  else $error("lup_fft_count: frame broken before its last sample");
  // verilog_format: on

endmodule
