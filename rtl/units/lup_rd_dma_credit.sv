module lup_rd_dma_credit
  import lup_pkg::*;
#(
  parameter int unsigned RingWords = StagingWords,
  parameter int unsigned RingAddrWidth = StgAddrWidth,
  parameter int unsigned SegCredits = 32,
  parameter int unsigned BeatsWidth = SegBeatsWidth,
  parameter int unsigned SegCreditWidth = $clog2(SegCredits + 1)
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       free_valid_i,
  input  logic  [   RingAddrWidth:0] free_words_i,
  input  logic                       take_i,
  input  logic  [    BeatsWidth-1:0] take_beats_i,
  input  slot_t                      take_slot_i,
  input  logic                       done_i,
  input  slot_t                      done_slot_i,
  input  logic  [         Slots-1:0] started_i,
  output logic  [   RingAddrWidth:0] words_o,
  output logic  [ RingAddrWidth-1:0] wptr_o,
  output logic  [SegCreditWidth-1:0] segs_o,
  output logic  [         Slots-1:0] busy_o
);

  localparam int unsigned CreditWidth = RingAddrWidth + 1;

  // ring words and segments not yet reserved
  logic [CreditWidth-1:0] words_d;
  logic [SegCreditWidth-1:0] segs_d;

  always_comb begin
    words_d = words_o;
    if (free_valid_i) words_d = words_d + free_words_i;
    if (take_i) words_d = words_d - CreditWidth'(take_beats_i);

    segs_d = segs_o;
    if (done_i) segs_d = segs_d + SegCreditWidth'(1);
    if (take_i) segs_d = segs_d - SegCreditWidth'(1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_o <= CreditWidth'(RingWords);
      wptr_o  <= '0;
      segs_o  <= SegCreditWidth'(SegCredits);
    end else begin
      words_o <= words_d;
      segs_o  <= segs_d;
      if (take_i) wptr_o <= wptr_o + RingAddrWidth'(take_beats_i);
    end
  end

  // segments of each slot not yet handed to the feeder
  logic [Slots-1:0][SegCreditWidth-1:0] count_q;
  logic [Slots-1:0] add;
  logic [Slots-1:0] sub;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      add[s] = take_i && take_slot_i == slot_t'(s);
      sub[s] = done_i && done_slot_i == slot_t'(s);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (add[s] != sub[s]) begin
          count_q[s] <= add[s] ? count_q[s] + SegCreditWidth'(1) : count_q[s] - SegCreditWidth'(1);
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      busy_o[s] = started_i[s] || (count_q[s] != '0);
    end
  end

  // assertions
`ifndef SYNTHESIS
  for (genvar s = 0; s < Slots; s++) begin : g_slot_assert
    count_no_underflow_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) sub[s] |-> count_q[s] != '0)
    else $error("segment count of a slot underflows");
  end

  words_return_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_valid_i |-> 32'(words_o) + 32'(free_words_i) <= 32'(RingWords))
  else $error("staging credit returned beyond the ring size");

  words_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) words_o <= CreditWidth'(RingWords))
  else $error("staging credit out of range");

  take_within_credit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_i |-> CreditWidth'(take_beats_i) <= words_o && segs_o != '0)
  else $error("segment reserved beyond the free words or segment credit");

  segs_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) segs_o <= SegCreditWidth'(SegCredits))
  else $error("segment credit out of range");

  segs_return_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_i |-> segs_o != SegCreditWidth'(SegCredits))
  else $error("segment credit returned without a segment");
`endif

endmodule
