module lup_job_engine_stats
  import lup_pkg::*;
#(
  parameter int unsigned NumStats = Bpus + 3
) (
  input  logic                                    clk_i,
  input  logic                                    rst_ni,
  input  stat_inc_t [NumStats-1:0]                stats_i,
  input  logic      [   Slots-1:0]                clear_i,
  output logic      [   Slots-1:0][StatWidth-1:0] saturations_o,
  output logic      [   Slots-1:0][StatWidth-1:0] floors_o,
  output logic      [   Slots-1:0][StatWidth-1:0] gated_o
);

  localparam int unsigned Kinds = 3;
  localparam int unsigned KindSaturations = 0;
  localparam int unsigned KindFloors = 1;
  localparam int unsigned KindGated = 2;
  localparam int unsigned LowCount = (NumStats + 1) / 2;
  localparam int unsigned HighCount = NumStats - LowCount;
  localparam int unsigned HalfSumWidth = StatIncWidth + $clog2(LowCount + 1);
  localparam int unsigned SumWidth = HalfSumWidth + 1;

  // increments split per slot and kind
  logic [Slots-1:0][Kinds-1:0][NumStats-1:0][StatIncWidth-1:0] inc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        for (int k = 0; k < NumStats; k++) begin
          if (stats_i[k].valid && stats_i[k].slot == slot_t'(s)) begin
            inc_q[s][KindSaturations][k] <= stats_i[k].saturations;
            inc_q[s][KindFloors][k] <= stats_i[k].floors;
            inc_q[s][KindGated][k] <= stats_i[k].gated;
          end else begin
            inc_q[s][KindSaturations][k] <= '0;
            inc_q[s][KindFloors][k] <= '0;
            inc_q[s][KindGated][k] <= '0;
          end
        end
      end
    end
  end

  // adder tree in two halves
  logic [Slots-1:0][Kinds-1:0][HalfSumWidth-1:0] low_q;
  logic [Slots-1:0][Kinds-1:0][HalfSumWidth-1:0] high_q;
  logic [Slots-1:0][Kinds-1:0][    SumWidth-1:0] sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q  <= '0;
      high_q <= '0;
      sum_q  <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        for (int c = 0; c < Kinds; c++) begin
          low_q[s][c]  <= low_sum(inc_q[s][c]);
          high_q[s][c] <= high_sum(inc_q[s][c]);
          sum_q[s][c]  <= SumWidth'(low_q[s][c]) + SumWidth'(high_q[s][c]);
        end
      end
    end
  end

  function automatic logic [HalfSumWidth-1:0] low_sum(
      input logic [NumStats-1:0][StatIncWidth-1:0] incs);
    logic [HalfSumWidth-1:0] total;
    total = '0;
    for (int k = 0; k < LowCount; k++) begin
      total += HalfSumWidth'(incs[k]);
    end
    return total;
  endfunction

  function automatic logic [HalfSumWidth-1:0] high_sum(
      input logic [NumStats-1:0][StatIncWidth-1:0] incs);
    logic [HalfSumWidth-1:0] total;
    total = '0;
    for (int k = LowCount; k < NumStats; k++) begin
      total += HalfSumWidth'(incs[k]);
    end
    return total;
  endfunction

  // Saturating per-slot counters, kept as two halves whose carry is passed on
  // one cycle later to keep the carry chains short. A counter that overflows
  // stays at all ones until it is cleared.
  localparam int unsigned HalfWidth = StatWidth / 2;
  localparam int unsigned CarryWidth = SumWidth - HalfWidth + 1;

  logic [Slots-1:0][Kinds-1:0][ HalfWidth-1:0] count_low_q;
  logic [Slots-1:0][Kinds-1:0][ HalfWidth-1:0] count_high_q;
  logic [Slots-1:0][Kinds-1:0][CarryWidth-1:0] carry_q;
  logic [Slots-1:0][Kinds-1:0]                 full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_low_q <= '0;
      count_high_q <= '0;
      carry_q <= '0;
      full_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        for (int c = 0; c < Kinds; c++) begin
          if (clear_i[s]) begin
            count_low_q[s][c] <= '0;
            count_high_q[s][c] <= '0;
            carry_q[s][c] <= '0;
            full_q[s][c] <= 1'b0;
          end else begin
            {carry_q[s][c], count_low_q[s][c]} <= (CarryWidth + HalfWidth)'(count_low_q[s][c]) +
                (CarryWidth + HalfWidth)'(sum_q[s][c][HalfWidth-1:0]) +
                ((CarryWidth + HalfWidth)'(sum_q[s][c][SumWidth-1:HalfWidth]) << HalfWidth);
            if ((HalfWidth + 1)'(count_high_q[s][c]) + (HalfWidth + 1)'(carry_q[s][c]) >
                (HalfWidth + 1)'({HalfWidth{1'b1}})) begin
              full_q[s][c] <= 1'b1;
            end
            count_high_q[s][c] <= count_high_q[s][c] + HalfWidth'(carry_q[s][c]);
          end
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      saturations_o[s] = full_q[s][KindSaturations] ? '1 :
          {count_high_q[s][KindSaturations], count_low_q[s][KindSaturations]};
      floors_o[s] = full_q[s][KindFloors] ? '1 :
          {count_high_q[s][KindFloors], count_low_q[s][KindFloors]};
      gated_o[s] = full_q[s][KindGated] ? '1 :
          {count_high_q[s][KindGated], count_low_q[s][KindGated]};
    end
  end

  // assertions
  // verilog_format: off
  for (genvar s = 0; s < Slots; s++) begin : g_assert
    for (genvar c = 0; c < Kinds; c++) begin : g_kind
      full_sticky_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
        full_q[s][c] && !clear_i[s] |=> full_q[s][c]);

      clear_empties_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
        clear_i[s] |=> !full_q[s][c] && count_low_q[s][c] == '0 && count_high_q[s][c] == '0);
    end
  end
  // verilog_format: on

  if (HighCount > LowCount) begin : g_bad_split
    $error("high half of the adder tree is larger than the low half");
  end

endmodule
