module lup_wr_dma_pack
  import lup_pkg::*;
#(
  parameter type         w_t      = lup_pkg::axi_w_t,
  parameter int unsigned MaxBeats = 5
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  logic                                  load_i,
  output logic                                  ready_o,
  input  logic [           ChunkBytes-1:0][7:0] bytes_i,
  input  logic [$clog2(WrDataWidth/8)-1:0]      offset_i,
  input  logic [      ChunkCountWidth-1:0]      nbytes_i,
  input  logic [   $clog2(MaxBeats+1)-1:0]      beats_i,
  input  logic [   $clog2(MaxBeats+1)-1:0]      first_beats_i,
  output logic                                  w_valid_o,
  input  logic                                  w_ready_i,
  output w_t                                    w_o
);

  localparam int unsigned BeatBytes = WrDataWidth / 8;
  localparam int unsigned PackBytes = MaxBeats * BeatBytes;
  localparam int unsigned PackPosWidth = $clog2(PackBytes + 1);
  localparam int unsigned BeatCntWidth = $clog2(MaxBeats + 1);

  typedef logic [PackBytes-1:0][7:0] pack_data_t;
  typedef logic [PackBytes-1:0] pack_strb_t;
  typedef logic [BeatCntWidth-1:0] beat_cnt_t;

  logic valid_q;
  pack_data_t data_q;
  pack_strb_t strb_q;
  beat_cnt_t beat_q;
  beat_cnt_t beats_q;
  beat_cnt_t first_beats_q;
  logic [PackPosWidth-1:0] start_q;
  logic [PackPosWidth-1:0] end_q;

  // rotate the chunk to its byte offset within the first beat
  logic [ChunkBytes-1:0] chunk_mask;
  pack_data_t rotated_data;
  pack_strb_t rotated_strb;

  always_comb begin
    for (int unsigned i = 0; i < ChunkBytes; i++) begin
      chunk_mask[i] = ChunkCountWidth'(i) < nbytes_i;
    end
  end

  assign rotated_data = pack_data_t'(bytes_i) << {offset_i, 3'b000};
  assign rotated_strb = pack_strb_t'(chunk_mask) << offset_i;

  // beat issue
  logic chunk_last;
  logic burst_last;
  logic w_done;

  assign chunk_last = beat_q == beats_q - beat_cnt_t'(1);
  assign burst_last = chunk_last || beat_q == first_beats_q - beat_cnt_t'(1);
  assign w_valid_o = valid_q;
  assign w_done = w_valid_o && w_ready_i;
  assign ready_o = !valid_q || (w_done && chunk_last);

  always_comb begin
    w_o      = '0;
    w_o.data = data_q[BeatBytes-1:0];
    w_o.strb = strb_q[BeatBytes-1:0];
    w_o.last = burst_last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= 1'b0;
      beat_q        <= '0;
      beats_q       <= '0;
      first_beats_q <= '0;
      start_q       <= '0;
      end_q         <= '0;
    end else if (load_i) begin
      valid_q       <= 1'b1;
      beat_q        <= '0;
      beats_q       <= beats_i;
      first_beats_q <= first_beats_i;
      start_q       <= PackPosWidth'(offset_i);
      end_q         <= PackPosWidth'(offset_i) + PackPosWidth'(nbytes_i);
    end else if (w_done) begin
      valid_q <= !chunk_last;
      beat_q  <= beat_q + beat_cnt_t'(1);
    end
  end

  // beat data moves down one beat per transfer
  always_ff @(posedge clk_i) begin
    if (load_i) begin
      data_q <= rotated_data;
      strb_q <= rotated_strb;
    end else if (w_done) begin
      data_q <= pack_data_t'(data_q[PackBytes-1:BeatBytes]);
      strb_q <= pack_strb_t'(strb_q[PackBytes-1:BeatBytes]);
    end
  end

  // assertions
  function automatic logic [BeatBytes-1:0] expected_strb(
      beat_cnt_t beat, logic [PackPosWidth-1:0] first, logic [PackPosWidth-1:0] limit);
    logic [BeatBytes-1:0] strb;
    int unsigned pos;
    for (int unsigned j = 0; j < BeatBytes; j++) begin
      pos = int'(beat) * BeatBytes + j;
      strb[j] = pos >= int'(first) && pos < int'(limit);
    end
    return strb;
  endfunction

  strobes_match_chunk_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_valid_o |-> w_o.strb == expected_strb(
      beat_q, start_q, end_q
  ))
  else $error("strobes outside the chunk bytes");

  strobes_not_empty_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_valid_o |-> w_o.strb != '0)
  else $error("beat without strobes");

  load_when_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> ready_o)
  else $error("chunk loaded while beats are pending");

  beat_counts_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_i |-> beats_i != '0 && first_beats_i != '0 && first_beats_i <= beats_i)
  else $error("beat counts out of range");

  // a count as wide as MaxBeats needs no upper bound
  if (2 ** BeatCntWidth - 1 > MaxBeats) begin : g_beats_bounded
    beats_bounded_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_i |-> beats_i <= beat_cnt_t'(MaxBeats))
    else $error("chunk longer than %0d beats", MaxBeats);
  end

  beats_match_span_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_i |-> int'(offset_i) + int'(nbytes_i) <= int'(beats_i) * BeatBytes
              && int'(offset_i) + int'(nbytes_i) > (int'(beats_i) - 1) * BeatBytes)
  else $error("beat count does not match the chunk span");

  beat_in_chunk_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q |-> beat_q < beats_q)
  else $error("beat index past the chunk");

endmodule
