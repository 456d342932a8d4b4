package lup_bpu_pkg;

  import lup_pkg::*;

  // array arithmetic widths
  localparam int unsigned AccWidth = 24;
  localparam int unsigned RootWidth = 25;
  localparam int unsigned GramWidth = 40;
  localparam int unsigned DiagGramWidth = LoadWidth + 2;
  localparam int unsigned XWidth = 25;
  localparam int unsigned YWidth = 26;
  localparam int unsigned SplitWidth = 13;
  localparam int unsigned PartLoWidth = XWidth + SplitWidth + 1;
  localparam int unsigned PartHiWidth = XWidth + YWidth - SplitWidth;
  localparam int unsigned SumWidth = XWidth + YWidth + 2;
  localparam int unsigned PivotFloor = 64;
  localparam int unsigned UnitDiag = 1 << 20;

  // saturation counts of one PE a cycle, a flag for each complex part, and in a
  // diagonal PE also those of its stored entry
  localparam int unsigned ComplexParts = 2;
  localparam int unsigned PeSatWidth = $clog2(ComplexParts + 1);
  localparam int unsigned DiagSatWidth = $clog2(2 * ComplexParts + 1);

  // counts of one array row and of the whole array a cycle, at least 8 bits for the total
  localparam int unsigned RowSatMax = ComplexParts * (Users - 1) + 2 * ComplexParts;
  localparam int unsigned RowSatWidth = $clog2(RowSatMax + 1);
  localparam int unsigned ArraySatMax = ComplexParts * Users * (Users - 1) / 2 + 2 * ComplexParts * Users;
  localparam int unsigned SatCountWidth = $clog2(ArraySatMax + 1) > 8 ? $clog2(ArraySatMax + 1) : 8;

  // rounding shifts of the array's products
  localparam int unsigned ShiftGram = 4;
  localparam int unsigned ShiftScale = 17;
  localparam int unsigned ShiftUpdate = 20;
  localparam int unsigned ShiftSolve = 13;
  localparam int unsigned ShiftSolveBack = 20;
  localparam int unsigned ShiftRoot = 24;
  localparam int unsigned ShiftRootBack = 17;
  localparam int unsigned ShiftW = 6;
  localparam int unsigned InitShiftFwd = 8;
  localparam int unsigned InitShiftBack = 4;
  localparam int unsigned DiffWidth = SumWidth - ShiftSolve + 1;

  // latencies of the array schedule
  localparam int unsigned MulLatency = 4;
  localparam int unsigned RsqrtLatency = 15;
  localparam int unsigned PassDelay = 2 * MulLatency - 1;
  localparam int unsigned SkewStep = PassDelay;
  localparam int unsigned ChainStep = 2 * MulLatency;
  localparam int unsigned OutLatency = 1;

  // Register stage at the array's inputs of the 16-user build, with one command copy for each
  // group of PEs in a row. The command would otherwise fan out to all 136 PEs from one register.
  localparam int unsigned ArrayInStages = Users > 8 ? 1 : 0;
  localparam int unsigned CmdGroupSize = 4;

  // Operand registers in front of the off-diagonal PE's multipliers in the 16-user build. Every
  // operand reaches the PE a cycle ahead of its command and is selected into the register, so
  // the schedule keeps its latencies.
  localparam bit OperandStage = Users > 8;

  // Radix-4 Booth digits of the bias engine's reciprocal seed in the 16-user build, registered
  // beside the seed for its check products. They take the seed's own stage, so the schedule
  // keeps its latencies.
  localparam bit SeedDigits = Users > 8;

  typedef struct packed {
    logic signed [AccWidth-1:0] re;
    logic signed [AccWidth-1:0] im;
  } cplx24_t;

  // radix-4 Booth digit of one group of three bits
  typedef struct packed {
    logic neg;
    logic one;
    logic two;
  } booth_t;

  function automatic booth_t booth_digit(input logic [2:0] group);
    booth_t digit;
    digit.neg = group[2] && !(group[1] && group[0]);
    digit.one = group[1] ^ group[0];
    digit.two = group == 3'b100 || group == 3'b011;
    return digit;
  endfunction

  typedef cplx24_t [Users-1:0] acc_vec_t;

  // diagonal loading of every column, LSB 2^-30
  typedef logic [Users-1:0][LoadWidth-1:0] load_vec_t;

  // soft input: the floor's additions, LSB 2^-20, and the interference columns' power of every
  // row of the unit columns, LSB 2^-40
  localparam int unsigned PowerWidth = 51;
  localparam int unsigned RowCountWidth = AntIdxWidth + 1;
  localparam int unsigned ShiftT = 8;

  typedef logic [Users-1:0][AccWidth-1:0] floor_vec_t;
  typedef logic [Users-1:0][PowerWidth-1:0] power_vec_t;

  // multiplier use, issued with the operands
  typedef enum logic [2:0] {
    MulNone   = 3'd0,
    MulGram   = 3'd1,
    MulScale  = 3'd2,
    MulUpdate = 3'd3,
    MulSolve  = 3'd4
  } mul_op_e;

  // array command of one cycle
  typedef struct packed {
    mul_op_e                 mul_op;
    logic                    gram_first;
    logic                    back;
    logic [UserIdxWidth-1:0] column;
    logic                    noise;
    logic                    load;
    logic                    pivot;
  } array_cmd_t;

  // saturation to s24 and s16, with the event flag
  typedef struct packed {
    logic                       event_flag;
    logic signed [AccWidth-1:0] value;
  } acc_sat_t;

  typedef struct packed {
    logic                          event_flag;
    logic signed [SampleWidth-1:0] value;
  } sample_sat_t;

  function automatic acc_sat_t acc_sat(input logic signed [SumWidth-1:0] value);
    acc_sat_t result;
    result.event_flag = !(&value[SumWidth-1:AccWidth-1] || !(|value[SumWidth-1:AccWidth-1]));
    result.value = value[AccWidth-1:0];
    if (result.event_flag) begin
      result.value = value[SumWidth-1] ? {1'b1, {(AccWidth - 1) {1'b0}}} : {1'b0, {(AccWidth - 1) {1'b1}}};
    end
    return result;
  endfunction

  function automatic sample_sat_t sample_sat(input logic signed [SumWidth-1:0] value);
    sample_sat_t result;
    result.event_flag = !(&value[SumWidth-1:SampleWidth-1] || !(|value[SumWidth-1:SampleWidth-1]));
    result.value = value[SampleWidth-1:0];
    if (result.event_flag) begin
      result.value = value[SumWidth-1] ? {1'b1, {(SampleWidth - 1) {1'b0}}} : {1'b0, {(SampleWidth - 1) {1'b1}}};
    end
    return result;
  endfunction

endpackage
