module lup_bpu_pe_diag
  import lup_pkg::*;
  import lup_bpu_pkg::*;
#(
  parameter int unsigned Row = 0
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  array_cmd_t                  cmd_i,
  input  logic                        active_i,
  input  logic       [NoiseWidth-1:0] noise_i,
  input  cplx16_t                     h_i,
  input  cplx24_t                     lrow_i,
  input  logic                        acc_valid_fwd_i,
  input  cplx24_t                     acc_fwd_i,
  input  logic                        acc_valid_back_i,
  input  cplx24_t                     acc_back_i,
  output cplx24_t                     chain_o,
  output logic                        out_valid_o,
  output cplx16_t                     out_o,
  output logic       [ RootWidth-1:0] root_o,
  output logic       [           2:0] sat_o,
  output logic                        floor_o
);

  localparam int unsigned Parts = 2;

  typedef logic signed [XWidth-1:0] x_t;
  typedef logic signed [YWidth-1:0] y_t;
  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic signed [GramWidth-1:0] gram_t;
  typedef logic signed [PartLoWidth-1:0] part_lo_t;
  typedef logic signed [PartHiWidth-1:0] part_hi_t;

  // own copy of the command, because it selects the operands of every multiplier
  array_cmd_t cmd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd <= '{mul_op: MulNone, default: '0};
    end else begin
      cmd <= cmd_i;
    end
  end

  logic own_column;
  logic later_column;
  cplx24_t acc_in;
  logic acc_valid;

  assign own_column = cmd.column == UserIdxWidth'(Row);
  if (Row == 0) begin : g_first
    assign later_column = 1'b0;
  end else begin : g_later
    assign later_column = cmd.column < UserIdxWidth'(Row);
  end
  assign acc_in = cmd.back ? acc_back_i : acc_fwd_i;
  assign acc_valid = cmd.back ? acc_valid_back_i : acc_valid_fwd_i;

  // operand select
  x_t [Parts-1:0] x_part;
  y_t [Parts-1:0] y_part;
  logic pair;
  sum_t rnd;

  always_comb begin
    x_part = {XWidth'(acc_in.im), XWidth'(acc_in.re)};
    y_part = {YWidth'({1'b0, root_o}), YWidth'({1'b0, root_o})};
    pair = 1'b0;
    rnd = cmd.back ? sum_t'(1) <<< (ShiftRootBack - 1) : sum_t'(1) <<< (ShiftRoot - 1);
    unique case (cmd.mul_op)
      MulGram: begin
        x_part = {XWidth'(h_i.im), XWidth'(h_i.re)};
        y_part = {YWidth'(h_i.im), YWidth'(h_i.re)};
        pair = 1'b1;
        rnd = '0;
      end
      MulUpdate: begin
        x_part = {XWidth'(lrow_i.im), XWidth'(lrow_i.re)};
        y_part = {YWidth'(lrow_i.im), YWidth'(lrow_i.re)};
        pair = 1'b1;
        rnd = sum_t'(1) <<< (ShiftUpdate - 1);
      end
      default: begin
      end
    endcase
  end

  // partial products
  part_lo_t [Parts-1:0] part_lo_q;
  part_hi_t [Parts-1:0] part_hi_q;
  logic pair_q;
  sum_t rnd_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < Parts; p++) begin
      part_lo_q[p] <= signed'(x_part[p]) * signed'({1'b0, y_part[p][SplitWidth-1:0]});
      part_hi_q[p] <= signed'(x_part[p]) * signed'(y_part[p][YWidth-1:SplitWidth]);
    end
    pair_q <= pair;
    rnd_q  <= rnd;
  end

  // full products, then the sums: a real pair for the Gram and the update, two parts for the solve
  localparam int unsigned Stages = MulLatency - 1;

  sum_t [Parts-1:0] prod_q;
  logic pair_q2;
  sum_t rnd_q2;
  sum_t sum_a_q;
  sum_t sum_b_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < Parts; p++) begin
      prod_q[p] <= sum_t'(signed'(part_lo_q[p])) + (sum_t'(signed'(part_hi_q[p])) <<< SplitWidth);
    end
    pair_q2 <= pair_q;
    rnd_q2  <= rnd_q;
    sum_a_q <= prod_q[0] + (pair_q2 ? prod_q[1] : '0) + rnd_q2;
    sum_b_q <= prod_q[1] + rnd_q2;
  end

  // consumers
  mul_op_e op_q[Stages];
  logic [Stages-1:0] first_q;
  logic [Stages-1:0] later_q;
  mul_op_e op_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Stages; s++) begin
        op_q[s] <= MulNone;
      end
      first_q <= '0;
      later_q <= '0;
    end else begin
      op_q[0] <= cmd.mul_op;
      for (int s = 1; s < Stages; s++) begin
        op_q[s] <= op_q[s-1];
      end
      first_q <= {first_q[Stages-2:0], cmd.gram_first};
      later_q <= {later_q[Stages-2:0], later_column};
    end
  end

  assign op_last = op_q[Stages-1];

  // gram accumulator and noise
  gram_t gram_q;

  always_ff @(posedge clk_i) begin
    if (op_last == MulGram) begin
      gram_q <= (first_q[Stages-1] ? '0 : gram_q) + GramWidth'(sum_a_q);
    end else if (cmd.noise) begin
      // N0 of active users and the rounding constant of the conversion
      gram_q <= gram_q + (active_i ? GramWidth'(noise_i) : '0) + GramWidth'(1 << (ShiftGram - 1));
    end
  end

  // pivot
  logic signed [AccWidth-1:0] pivot_q;
  logic update_en;
  sum_t load_value;
  sum_t update_value;
  logic signed [DiffWidth-1:0] update_diff;

  assign update_en = op_last == MulUpdate && later_q[Stages-1];
  assign load_value = sum_t'(gram_q) >>> ShiftGram;
  assign update_diff = DiffWidth'(pivot_q) - DiffWidth'(sum_a_q >>> ShiftUpdate);
  assign update_value = sum_t'(update_diff);

  acc_sat_t load_sat;
  acc_sat_t update_sat;

  // converted a cycle ahead of the load command
  always_ff @(posedge clk_i) begin
    load_sat <= acc_sat(load_value);
  end

  assign update_sat = acc_sat(update_value);

  always_ff @(posedge clk_i) begin
    if (cmd.load) begin
      pivot_q <= active_i ? load_sat.value : AccWidth'(UnitDiag);
    end else if (update_en) begin
      pivot_q <= update_sat.value;
    end
  end

  // reciprocal square root of the floored pivot
  logic pivot_start;
  logic floored;
  logic [AccWidth-2:0] pivot_floored;
  logic root_valid;
  logic [RootWidth-1:0] root;

  assign pivot_start = cmd.pivot && own_column;
  assign floored = pivot_q < signed'(AccWidth'(PivotFloor));
  assign pivot_floored = floored ? (AccWidth - 1)'(PivotFloor) : pivot_q[AccWidth-2:0];

  lup_bpu_rsqrt #(
    .PivotWidth(AccWidth),
    .RootWidth (RootWidth)
  ) u_rsqrt (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (pivot_start),
    .pivot_i    (pivot_floored),
    .out_valid_o(root_valid),
    .root_o     (root)
  );

  always_ff @(posedge clk_i) begin
    if (root_valid) begin
      root_o <= root;
    end
  end

  // solve: z = sat_s(rs(acc r, 24), 16) forward, w = sat_s(rs(acc r, 17), 24) back
  logic [Stages-1:0] solve_valid_q;
  logic solve_en;
  sample_sat_t z_sat_re;
  sample_sat_t z_sat_im;
  acc_sat_t w_sat_re;
  acc_sat_t w_sat_im;
  logic chain_valid_q;
  logic chain_back_q;

  assign solve_en = solve_valid_q[Stages-1] && op_last == MulSolve;
  assign z_sat_re = sample_sat(sum_a_q >>> ShiftRoot);
  assign z_sat_im = sample_sat(sum_b_q >>> ShiftRoot);
  assign w_sat_re = acc_sat(sum_a_q >>> ShiftRootBack);
  assign w_sat_im = acc_sat(sum_b_q >>> ShiftRootBack);

  always_ff @(posedge clk_i) begin
    if (cmd.back) begin
      chain_o.re <= w_sat_re.value;
      chain_o.im <= w_sat_im.value;
    end else begin
      chain_o.re <= AccWidth'(z_sat_re.value);
      chain_o.im <= AccWidth'(z_sat_im.value);
    end
  end

  // stored entry, W = sat_s(rs(w, 6), 16) back, z as it is forward
  sample_sat_t out_sat_re;
  sample_sat_t out_sat_im;
  logic [1:0] out_sat_d;

  assign out_sat_re = sample_sat((sum_t'(chain_o.re) + sum_t'(1 << (ShiftW - 1))) >>> ShiftW);
  assign out_sat_im = sample_sat((sum_t'(chain_o.im) + sum_t'(1 << (ShiftW - 1))) >>> ShiftW);
  assign out_sat_d = chain_valid_q && chain_back_q && active_i
                   ? {1'b0, out_sat_re.event_flag} + {1'b0, out_sat_im.event_flag} : '0;

  always_ff @(posedge clk_i) begin
    if (chain_back_q) begin
      out_o.re <= out_sat_re.value;
      out_o.im <= out_sat_im.value;
    end else begin
      out_o.re <= chain_o.re[SampleWidth-1:0];
      out_o.im <= chain_o.im[SampleWidth-1:0];
    end
  end

  // events of active users
  logic [2:0] sat_d;

  always_comb begin
    sat_d = '0;
    if (active_i) begin
      if (cmd.load) begin
        sat_d = {2'b0, load_sat.event_flag};
      end else if (update_en) begin
        sat_d = {2'b0, update_sat.event_flag};
      end else if (solve_en && cmd.back) begin
        sat_d = {2'b0, w_sat_re.event_flag} + {2'b0, w_sat_im.event_flag};
      end else if (solve_en) begin
        sat_d = {2'b0, z_sat_re.event_flag} + {2'b0, z_sat_im.event_flag};
      end
    end
    sat_d += {1'b0, out_sat_d};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      solve_valid_q <= '0;
      chain_valid_q <= 1'b0;
      chain_back_q <= 1'b0;
      out_valid_o <= 1'b0;
      sat_o <= '0;
      floor_o <= 1'b0;
    end else begin
      solve_valid_q <= {solve_valid_q[Stages-2:0], acc_valid && cmd.mul_op == MulSolve};
      chain_valid_q <= solve_en;
      chain_back_q <= cmd.back;
      out_valid_o <= chain_valid_q;
      sat_o <= sat_d;
      floor_o <= pivot_start && floored && active_i;
    end
  end

  // assertions
  pivot_positive_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pivot_start |-> pivot_floored >= (AccWidth - 1)'(PivotFloor));

  root_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) root_valid |=> !$isunknown(
      root_o
  ) && root_o != '0);

  padded_unfloored_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pivot_start && !active_i |-> !floored);

endmodule
