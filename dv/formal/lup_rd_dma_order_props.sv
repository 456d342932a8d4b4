module lup_rd_dma_order_props #(
  parameter type         key_t      = logic,
  parameter int unsigned SegCredits = 32,
  parameter int unsigned WordsWidth = 16,
  parameter int unsigned FreeWidth  = 12,
  parameter int unsigned OpenWidth  = $clog2(SegCredits + 1) + 1
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  walk_valid_i,
  input  key_t                  walk_key_i,
  input  logic [WordsWidth-1:0] walk_words_i,
  input  logic                  pick_i,
  input  logic                  seg_done_i,
  input  logic [WordsWidth-1:0] seg_words_i,
  input  logic                  free_valid_i,
  input  logic [ FreeWidth-1:0] free_words_i,
  output logic                  settled_o,
  output logic [ OpenWidth-1:0] seg_open_o,
  output logic [WordsWidth-1:0] reserved_o,
  output logic [WordsWidth-1:0] unfreed_o,
  output logic                  held_o,
  output key_t                  key_o,
  output logic [ OpenWidth-1:0] ahead_o
);

  typedef logic [WordsWidth-1:0] words_t;

  words_t freed;

  assign freed = free_valid_i ? words_t'(free_words_i) : '0;

  // segments walked and not yet handed on, and ring words reserved and handed on
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_o  <= 1'b0;
      seg_open_o <= '0;
      reserved_o <= '0;
      unfreed_o  <= '0;
    end else begin
      settled_o  <= 1'b1;
      seg_open_o <= seg_open_o + OpenWidth'(walk_valid_i) - OpenWidth'(seg_done_i);
      reserved_o <= reserved_o + (walk_valid_i ? walk_words_i : '0) - freed;
      unfreed_o  <= unfreed_o + (seg_done_i ? seg_words_i : '0) - freed;
    end
  end

  // one tracked segment, from the walker to the feeder
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_o  <= 1'b0;
      key_o   <= '0;
      ahead_o <= '0;
    end else if (held_o) begin
      if (seg_done_i) begin
        if (ahead_o == '0) begin
          held_o <= 1'b0;
        end else begin
          ahead_o <= ahead_o - 1'b1;
        end
      end
    end else if (walk_valid_i && pick_i) begin
      held_o  <= 1'b1;
      key_o   <= walk_key_i;
      ahead_o <= seg_open_o - OpenWidth'(seg_done_i);
    end
  end

endmodule
