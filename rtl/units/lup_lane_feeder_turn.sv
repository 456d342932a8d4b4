module lup_lane_feeder_turn
  import lup_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          wr_valid_i,
  input  logic       [LaneIdxWidth-1:0] wr_lane_i,
  input  logic                          wr_word_i,
  input  logic       [ RdDataWidth-1:0] wr_data_i,
  input  logic                          rd_valid_i,
  input  logic       [ AntIdxWidth-1:0] rd_index_i,
  input  lane_mask_t                    rd_mask_i,
  output lane_vec_t                     rd_data_o
);

  localparam int unsigned WordsPerVector = 2;
  localparam int unsigned PackedSampleWidth = 2 * SampleWidth;
  localparam int unsigned SamplesPerWord = RdDataWidth / PackedSampleWidth;
  localparam int unsigned SampleIdxWidth = $clog2(SamplesPerWord);

  typedef logic [PackedSampleWidth-1:0] packed_sample_t;

  // word 0 holds antennas 0 to 31 and word 1 antennas 32 to 63 of every lane
  logic [         Lanes-1:0][WordsPerVector-1:0][RdDataWidth-1:0] vector_q;

  logic                                                           rd_word;
  logic [SampleIdxWidth-1:0]                                      rd_sample;

  always_ff @(posedge clk_i) begin
    if (wr_valid_i) begin
      vector_q[wr_lane_i][wr_word_i] <= wr_data_i;
    end
  end

  assign rd_word   = rd_index_i[AntIdxWidth-1];
  assign rd_sample = rd_index_i[SampleIdxWidth-1:0];

  // sample select, I in the low half of the staged sample
  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      packed_sample_t sample;
      sample = vector_q[l][rd_word][PackedSampleWidth*rd_sample+:PackedSampleWidth];
      if (rd_mask_i[l]) begin
        rd_data_o[l].re = sample[SampleWidth-1:0];
        rd_data_o[l].im = sample[PackedSampleWidth-1:SampleWidth];
      end else begin
        rd_data_o[l] = '0;
      end
    end
  end

  // assertions
  no_write_under_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_valid_i && rd_valid_i |-> wr_word_i != rd_word)
  else $error("turn buffer word overwritten while it is read out");

endmodule
