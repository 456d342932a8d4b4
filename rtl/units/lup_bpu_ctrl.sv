module lup_bpu_ctrl
  import lup_pkg::*;
  import lup_bpu_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          row_valid_i,
  input  logic                          row_first_i,
  input  logic                          row_last_i,
  input  logic                          w_free_i,
  input  logic                          terms_valid_i,
  input  logic       [UserCntWidth-1:0] units_i,
  output array_cmd_t                    cmd_o,
  output logic                          h_read_o,
  output logic       [ AntIdxWidth-1:0] h_addr_o,
  output logic                          z_read_o,
  output logic       [ AntIdxWidth-1:0] z_addr_o,
  output logic                          unit_read_o,
  output logic       [UserIdxWidth-1:0] unit_addr_o,
  output logic                          solve_o,
  output logic                          back_o,
  output logic                          done_o
);

  // build schedule, in cycles after the last Gram row
  localparam int unsigned NoiseAt = MulLatency - 1;
  localparam int unsigned LoadAt = NoiseAt + 2;
  localparam int unsigned PreludeLength = LoadAt + 1;

  // one Cholesky column, from its pivot
  localparam int unsigned ScaleAt = RsqrtLatency + 1;
  localparam int unsigned UpdateAt = ScaleAt + MulLatency + 1;
  localparam int unsigned ColumnLength = UpdateAt + MulLatency;

  // substitution: RAM read, input stage, skew, chain of every user and deskew
  localparam int unsigned SolveLatency = 2 + ArrayInStages + ChainStep * (Users - 1) + MulLatency +
      OutLatency;
  localparam int unsigned SolveLength = Antennas + SolveLatency + 1;
  localparam int unsigned BiasReadAt = SolveLatency - 1;

  localparam int unsigned StepWidth = 8;

  if (SolveLength + Users > 2 ** StepWidth || ColumnLength > 2 ** StepWidth) begin : g_bad_step
    $error("lup_bpu_ctrl: a phase of %0d cycles overflows the step counter", SolveLength);
  end

  typedef enum logic [2:0] {
    StIdle    = 3'd0,
    StGram    = 3'd1,
    StPrelude = 3'd2,
    StColumn  = 3'd3,
    StForward = 3'd4,
    StWait    = 3'd5,
    StBack    = 3'd6,
    StTerms   = 3'd7
  } state_e;

  state_e state_q;
  logic [StepWidth-1:0] step_q;
  logic [UserIdxWidth-1:0] column_q;

  logic last_column;
  logic last_step;
  assign last_column = column_q == UserIdxWidth'(Users - 1);

  // a soft-input matrix streams its unit columns after the antenna rows
  assign last_step   = step_q == StepWidth'(SolveLength - 1) + StepWidth'(units_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= StIdle;
      step_q   <= '0;
      column_q <= '0;
    end else begin
      step_q <= step_q + StepWidth'(1);
      unique case (state_q)
        StIdle: begin
          if (row_valid_i && row_first_i) begin
            state_q <= StGram;
          end
        end
        StGram: begin
          if (row_valid_i && row_last_i) begin
            state_q <= StPrelude;
            step_q  <= '0;
          end
        end
        StPrelude: begin
          if (step_q == StepWidth'(PreludeLength - 1)) begin
            state_q  <= StColumn;
            step_q   <= '0;
            column_q <= '0;
          end
        end
        StColumn: begin
          // the last column needs its root only, which the solve waits for
          if (last_column && step_q == '0) begin
            state_q <= StForward;
            step_q  <= '0;
          end else if (step_q == StepWidth'(ColumnLength - 1)) begin
            step_q   <= '0;
            column_q <= column_q + UserIdxWidth'(1);
          end
        end
        StForward: begin
          if (last_step) begin
            state_q <= StWait;
          end
        end
        StWait: begin
          step_q <= '0;
          if (w_free_i) begin
            state_q <= StBack;
          end
        end
        StBack: begin
          if (last_step) begin
            state_q <= StTerms;
          end
        end
        StTerms: begin
          if (terms_valid_i) begin
            state_q  <= StIdle;
            column_q <= '0;
          end
        end
        default: begin
          state_q <= StIdle;
        end
      endcase
    end
  end

  // commands, registered because they fan out to every PE
  array_cmd_t cmd;

  always_comb begin
    cmd = '0;
    cmd.mul_op = MulNone;
    cmd.column = column_q;
    cmd.back = state_q inside {StWait, StBack, StTerms};
    unique case (state_q)
      StIdle, StGram: begin
        if (row_valid_i) begin
          cmd.mul_op = MulGram;
          cmd.gram_first = row_first_i;
        end
      end
      StPrelude: begin
        cmd.noise = step_q == StepWidth'(NoiseAt);
        cmd.load  = step_q == StepWidth'(LoadAt);
      end
      StColumn: begin
        cmd.pivot = step_q == '0;
        if (step_q == StepWidth'(ScaleAt)) begin
          cmd.mul_op = MulScale;
        end else if (step_q == StepWidth'(UpdateAt)) begin
          cmd.mul_op = MulUpdate;
        end
      end
      StForward, StBack: begin
        cmd.mul_op = MulSolve;
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_o <= '{mul_op: MulNone, default: '0};
    end else begin
      cmd_o <= cmd;
    end
  end

  // RAM reads
  always_comb begin
    h_read_o = 1'b0;
    h_addr_o = step_q[AntIdxWidth-1:0];
    z_read_o = 1'b0;
    z_addr_o = step_q[AntIdxWidth-1:0];
    unit_read_o = state_q inside {StForward, StBack} && step_q >= StepWidth'(Antennas) &&
        step_q < StepWidth'(Antennas) + StepWidth'(units_i);
    unit_addr_o = UserIdxWidth'(step_q - StepWidth'(Antennas));
    if (state_q == StForward) begin
      h_read_o = step_q < StepWidth'(Antennas);
    end else if (state_q == StBack) begin
      z_read_o = step_q < StepWidth'(Antennas);
      h_read_o = step_q >= StepWidth'(BiasReadAt) && step_q < StepWidth'(BiasReadAt + Antennas);
      h_addr_o = AntIdxWidth'(step_q - StepWidth'(BiasReadAt));
    end
  end

  assign solve_o = state_q inside {StForward, StBack};
  assign back_o  = cmd_o.back;
  assign done_o  = state_q == StTerms && terms_valid_i;

  // assertions
  step_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q inside {StForward, StBack} |-> step_q < StepWidth'(SolveLength) + StepWidth'(units_i));

  units_steady_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q != StIdle |=> $stable(
      units_i
  ) || state_q == StIdle);

  no_row_while_building_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    row_valid_i |-> state_q inside {StIdle, StGram});

  first_row_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_valid_i && row_first_i |-> state_q == StIdle);

endmodule
