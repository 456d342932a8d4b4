module lup_fifo_props #(
  parameter int unsigned Depth = 4,
  parameter int unsigned Width = 4
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic             flush_i,
  input logic             in_valid_i,
  input logic [Width-1:0] in_data_i,
  input logic             out_ready_i,
  input logic [Width-1:0] token_a_i,
  input logic [Width-1:0] token_b_i
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);
  localparam logic [CountWidth-1:0] LastPos = CountWidth'(Depth - 1);

  typedef logic [Width-1:0] data_t;

  // one tracked token: held, entries ahead of it, gone, ready cycles waited
  typedef struct packed {
    logic                  held;
    logic                  gone;
    logic [CountWidth-1:0] ahead;
    logic [CountWidth-1:0] waited;
  } track_t;

  logic in_ready;
  logic out_valid;
  data_t out_data;
  logic [CountWidth-1:0] count;

  lup_fifo #(
    .Depth (Depth),
    .data_t(data_t)
  ) u_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (flush_i),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready),
    .in_data_i  (in_data_i),
    .out_valid_o(out_valid),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data),
    .count_o    (count)
  );

  logic push;
  logic pop;
  logic settled_q;
  logic [CountWidth:0] level_q;
  logic a_first_q;
  track_t track_a_q;
  track_t track_b_q;
  track_t track_a_d;
  track_t track_b_d;

  assign push = in_valid_i && in_ready;
  assign pop  = out_valid && out_ready_i;

  function automatic track_t next_track(track_t track, logic push_token,
                                        logic [CountWidth-1:0] level);
    track_t next;
    next = track;
    if (track.held && pop) begin
      if (track.ahead == '0) begin
        next.held = 1'b0;
        next.gone = 1'b1;
      end else begin
        next.ahead = track.ahead - 1'b1;
      end
      next.waited = track.waited + 1'b1;
    end
    if (push_token) begin
      next.held   = 1'b1;
      next.ahead  = pop ? level - 1'b1 : level;
      next.waited = '0;
    end
    if (flush_i) begin
      next = '0;
    end
    return next;
  endfunction

  assign track_a_d = next_track(track_a_q, push && in_data_i == token_a_i, count);
  assign track_b_d = next_track(track_b_q, push && in_data_i == token_b_i, count);

  // independent occupancy count and token order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= 1'b0;
      level_q   <= '0;
      a_first_q <= 1'b0;
      track_a_q <= '0;
      track_b_q <= '0;
    end else begin
      settled_q <= 1'b1;
      track_a_q <= track_a_d;
      track_b_q <= track_b_d;
      if (flush_i) begin
        level_q   <= '0;
        a_first_q <= 1'b0;
      end else begin
        level_q <= level_q + (CountWidth + 1)'(push) - (CountWidth + 1)'(pop);
        if (push && in_data_i == token_a_i && !track_b_q.held && !track_b_q.gone) begin
          a_first_q <= 1'b1;
        end
      end
    end
  end

`ifdef FORMAL
  // the tokens are arbitrary constants, distinct, and each enters at most once between flushes
  data_t token_a_q;
  data_t token_b_q;
  logic  init_q = 1'b1;

  // a self-holding flop would be optimized into a free input, so the tokens are sampled once
  always @(posedge clk_i) begin
    init_q <= 1'b0;
    if (init_q) begin
      token_a_q <= token_a_i;
      token_b_q <= token_b_i;
    end
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end else begin
      assume (token_a_i == token_a_q);
      assume (token_b_i == token_b_q);
    end
    assume (token_a_i != token_b_i);
    if (in_valid_i && in_data_i == token_a_i) begin
      assume (!track_a_q.held && !track_a_q.gone);
    end
    if (in_valid_i && in_data_i == token_b_i) begin
      assume (!track_b_q.held && !track_b_q.gone);
    end
  end

  always_comb begin
    if (rst_ni) begin
      // count agrees with the transfers, and ready and valid follow it
      assert ({1'b0, count} == level_q);
      assert ({1'b0, count} <= {1'b0, FullCount});
      assert (out_valid == (count != '0));
      assert (!settled_q || in_ready == (count != FullCount));

      // nothing lost: a token at the head is presented
      assert (!track_a_q.held || track_a_q.ahead != '0 || (out_valid && out_data == token_a_i));
      assert (!track_b_q.held || track_b_q.ahead != '0 || (out_valid && out_data == token_b_i));

      // nothing duplicated or invented: the token shows only at its own turn
      assert (!out_valid || out_data != token_a_i || (track_a_q.held && track_a_q.ahead == '0));
      assert (!out_valid || out_data != token_b_i || (track_b_q.held && track_b_q.ahead == '0));

      // every token sits inside the occupied part
      assert (!track_a_q.held || track_a_q.ahead < count);
      assert (!track_b_q.held || track_b_q.ahead < count);

      // order kept
      assert (!(track_a_q.held && track_b_q.held) ||
              (a_first_q ? track_a_q.ahead < track_b_q.ahead : track_b_q.ahead < track_a_q.ahead));

      // progress: a token leaves at the latest on the Depth-th cycle with out_ready high
      assert (!track_a_q.held || track_a_q.waited <= LastPos);
      assert (!track_b_q.held || track_b_q.waited <= LastPos);
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (track_a_q.gone && track_b_q.gone && a_first_q);
      cover (count == FullCount && track_a_q.held && track_a_q.ahead == LastPos);
    end
  end
`else
  // the same properties as concurrent assertions, for the simulator
  // verilog_format: off
  level_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    {1'b0, count} == level_q);

  count_bounded_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    {1'b0, count} <= {1'b0, FullCount});

  valid_from_count_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid == (count != '0));

  ready_from_count_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    settled_q |-> in_ready == (count != FullCount));

  a_presented_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    track_a_q.held && track_a_q.ahead == '0 |-> out_valid && out_data == token_a_i);

  b_presented_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    track_b_q.held && track_b_q.ahead == '0 |-> out_valid && out_data == token_b_i);

  a_once_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid && out_data == token_a_i |-> track_a_q.held && track_a_q.ahead == '0);

  b_once_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid && out_data == token_b_i |-> track_b_q.held && track_b_q.ahead == '0);

  a_inside_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    track_a_q.held |-> track_a_q.ahead < count);

  b_inside_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    track_b_q.held |-> track_b_q.ahead < count);

  order_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    track_a_q.held && track_b_q.held |->
    (a_first_q ? track_a_q.ahead < track_b_q.ahead : track_b_q.ahead < track_a_q.ahead));

  a_progress_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    track_a_q.held |-> track_a_q.waited <= LastPos);

  b_progress_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    track_b_q.held |-> track_b_q.waited <= LastPos);

  // the stimulus must keep the assumptions of the proof
  tokens_distinct_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    token_a_i != token_b_i);

  a_enters_once_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i && in_data_i == token_a_i |-> !track_a_q.held && !track_a_q.gone);

  b_enters_once_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i && in_data_i == token_b_i |-> !track_b_q.held && !track_b_q.gone);

  both_passed_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
    track_a_q.gone && track_b_q.gone && a_first_q);
  // verilog_format: on
`endif

endmodule
