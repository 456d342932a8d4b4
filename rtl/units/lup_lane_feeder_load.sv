module lup_lane_feeder_load
  import lup_pkg::*;
(
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  logic                           start_i,
  input  logic                           start_word_i,
  input  logic                           start_prior_i,
  input  frame_kind_e                    start_kind_i,
  input  logic        [StgAddrWidth-1:0] start_base_i,
  input  logic        [UserCntWidth-1:0] start_columns_i,
  input  lane_mask_t                     start_mask_i,
  output logic                           busy_o,
  output logic                           rd_valid_o,
  output logic        [StgAddrWidth-1:0] rd_addr_o,
  input  logic                           rd_valid_i,
  output logic                           turn_valid_o,
  output logic        [LaneIdxWidth-1:0] turn_lane_o,
  output logic                           turn_word_o,
  output logic                           prior_valid_o,
  output logic        [LaneIdxWidth-1:0] prior_user_o,
  output logic                           done_o,
  output logic                           done_word_o,
  output logic                           done_prior_o
);

  localparam int unsigned StagingReadLatency = 2;

  typedef struct packed {
    logic [LaneIdxWidth-1:0] lane;
    logic                    word;
    logic                    prior;
    logic                    last;
  } rd_tag_t;

  // lane walk, one lane per cycle up to the last valid lane
  logic                                 active_q;
  logic                                 word_q;
  logic                                 prior_q;
  frame_kind_e                          kind_q;
  logic        [      StgAddrWidth-1:0] base_q;
  logic        [      UserCntWidth-1:0] columns_q;
  lane_mask_t                           mask_q;
  logic        [      LaneIdxWidth-1:0] lane_q;

  logic                                 step_read;
  logic                                 step_last;
  logic        [      StgAddrWidth-1:0] step_offset;
  lane_mask_t                           above_mask;

  // read request and tag delay line
  rd_tag_t                              rd_tag_q;
  rd_tag_t     [StagingReadLatency-1:0] tag_pipe_q;
  logic        [StagingReadLatency-1:0] tag_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      word_q <= 1'b0;
      prior_q <= 1'b0;
      kind_q <= FrameH;
      base_q <= '0;
      columns_q <= '0;
      mask_q <= '0;
      lane_q <= '0;
    end else if (start_i) begin
      active_q <= 1'b1;
      word_q <= start_word_i;
      prior_q <= start_prior_i;
      kind_q <= start_kind_i;
      base_q <= start_base_i;
      columns_q <= start_columns_i;
      mask_q <= start_mask_i;
      lane_q <= '0;
    end else if (active_q) begin
      lane_q <= lane_q + 1'b1;
      if (step_last) begin
        active_q <= 1'b0;
      end
    end
  end

  // word offset of the lane, with the low basepoint's columns first in an H segment. A prior
  // load walks the users' words, one word a user.
  always_comb begin
    if (prior_q) begin
      step_offset = StgAddrWidth'(lane_q);
    end else if (kind_q == FrameH && lane_q[LaneIdxWidth-1]) begin
      step_offset = StgAddrWidth'(2 * columns_q) + StgAddrWidth'({lane_q[LaneIdxWidth-2:0], 1'b0});
    end else begin
      step_offset = StgAddrWidth'({lane_q, 1'b0});
    end
  end

  always_comb begin
    above_mask = '0;
    for (int l = 0; l < Lanes; l++) begin
      above_mask[l] = (LaneIdxWidth'(l) > lane_q);
    end
  end

  assign step_read = active_q && (prior_q || mask_q[lane_q]);
  assign step_last = prior_q ? (32'(lane_q) + 1 == 32'(columns_q)) : (mask_q & above_mask) == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_o <= 1'b0;
      rd_addr_o  <= '0;
      rd_tag_q   <= '0;
    end else begin
      rd_valid_o <= step_read;
      if (step_read) begin
        rd_addr_o <= base_q + step_offset + StgAddrWidth'(word_q);
        rd_tag_q  <= '{lane: lane_q, word: word_q, prior: prior_q, last: step_last};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= '0;
      tag_pipe_q  <= '0;
    end else begin
      tag_valid_q[0] <= rd_valid_o;
      tag_pipe_q[0]  <= rd_tag_q;
      for (int s = 1; s < StagingReadLatency; s++) begin
        tag_valid_q[s] <= tag_valid_q[s-1];
        tag_pipe_q[s]  <= tag_pipe_q[s-1];
      end
    end
  end

  logic read_prior;

  assign read_prior    = tag_pipe_q[StagingReadLatency-1].prior;
  assign turn_valid_o  = tag_valid_q[StagingReadLatency-1] && !read_prior;
  assign turn_lane_o   = tag_pipe_q[StagingReadLatency-1].lane;
  assign turn_word_o   = tag_pipe_q[StagingReadLatency-1].word;
  assign prior_valid_o = tag_valid_q[StagingReadLatency-1] && read_prior;
  assign prior_user_o  = tag_pipe_q[StagingReadLatency-1].lane;
  assign done_o        = tag_valid_q[StagingReadLatency-1] && tag_pipe_q[StagingReadLatency-1].last;
  assign done_word_o   = turn_word_o;
  assign done_prior_o  = read_prior;

  // busy until the last word has reached the turn buffer
  assign busy_o        = active_q || rd_valid_o || (|tag_valid_q);

  // assertions
  start_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o)
  else $error("load started while a load is running");

  start_mask_nonzero_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i && !start_prior_i |-> start_mask_i != '0)
  else $error("load started for a frame without valid lanes");

  columns_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> start_columns_i != '0 && start_columns_i <= UserCntWidth'(Users));

  latency_matches_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_valid_i == (turn_valid_o || prior_valid_o))
  else $error("staging read latency differs from the tag delay line");

endmodule
