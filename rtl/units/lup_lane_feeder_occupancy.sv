module lup_lane_feeder_occupancy
  import lup_pkg::*;
#(
  parameter int unsigned Depth         = 4,
  parameter int unsigned BeatsWidth    = SegBeatsWidth,
  parameter int unsigned StgWidth      = StgAddrWidth,
  parameter int unsigned QueueCntWidth = $clog2(Depth + 1)
) (
  input  logic                                         clk_i,
  input  logic                                         rst_ni,
  input  logic                                         push_i,
  input  slot_t                                        push_slot_i,
  input  logic                                         pop_i,
  input  slot_t                                        pop_slot_i,
  input  logic  [QueueCntWidth-1:0]                    queue_count_i,
  input  logic  [   BeatsWidth-1:0]                    cur_words_i,
  input  logic  [   BeatsWidth-1:0]                    nxt_words_i,
  output logic                                         free_valid_o,
  output logic  [       StgWidth:0]                    free_words_o,
  output logic  [        Slots-1:0][QueueCntWidth-1:0] queued_o
);

  // ring words back to the read DMA
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_o <= 1'b0;
      free_words_o <= '0;
    end else begin
      free_valid_o <= (cur_words_i != '0) || (nxt_words_i != '0);
      free_words_o <= (StgWidth + 1)'(cur_words_i) + (StgWidth + 1)'(nxt_words_i);
    end
  end

  // segments queued per slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_o <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        queued_o[s] <= queued_o[s] + QueueCntWidth'(push_i && push_slot_i == slot_t'(s)) -
                       QueueCntWidth'(pop_i && pop_slot_i == slot_t'(s));
      end
    end
  end

  // assertions
`ifndef SYNTHESIS
  queue_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (queued_o[0] + queued_o[Slots-1]) == queue_count_i)
  else $error("per-slot segment counts disagree with the segment queue");

  one_return_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cur_words_i == '0 || nxt_words_i == '0)
  else $error("two segments returned their ring words in one cycle");
`endif

endmodule
