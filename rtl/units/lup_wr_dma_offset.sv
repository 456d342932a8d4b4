module lup_wr_dma_offset
  import lup_pkg::*;
#(
  parameter cfg_t        Cfg      = CfgFr2,
  parameter int unsigned OffWidth = 20
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  job_ctx_array_t                    job_ctx_i,
  input  job_start_t                        job_start_i,
  input  slot_t                             slot_i,
  input  logic           [UserIdxWidth-1:0] user_i,
  input  logic                              first_i,
  input  logic                              advance_i,
  output logic           [    OffWidth-1:0] offset_o
);

  localparam int unsigned StrideWidth = NscWidth + 3;
  localparam int unsigned StepWidth = QmWidth + LaneIdxWidth;

  typedef logic [OffWidth-1:0] off_t;
  typedef logic [StrideWidth-1:0] stride_t;

  stride_t [Slots-1:0][Users-1:0] stride_q;
  off_t [Slots-1:0][Users-1:0] group_off_q;
  off_t [Slots-1:0][Users-1:0] symbol_off_q;

  // symbol stride Nsc * Q, once per job from the even bits of Q
  function automatic stride_t symbol_stride(logic [NscWidth-1:0] nsc, logic [QmWidth-1:1] qm);
    stride_t times2;
    stride_t times4;
    stride_t times8;
    times2 = qm[1] ? stride_t'({nsc, 1'b0}) : '0;
    times4 = qm[2] ? stride_t'({nsc, 2'b0}) : '0;
    times8 = qm[3] ? stride_t'({nsc, 3'b0}) : '0;
    return times2 + times4 + times8;
  endfunction

  logic [QmWidth-1:0] qm;
  logic [StepWidth-1:0] group_step;
  off_t group_off;
  off_t symbol_off;

  assign qm = job_ctx_i[slot_i].qm[user_i];
  assign group_step = {qm, LaneIdxWidth'(0)};
  assign group_off = group_off_q[slot_i][user_i];
  assign symbol_off = symbol_off_q[slot_i][user_i];
  assign offset_o = first_i ? group_off : symbol_off;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stride_q <= '0;
    end else if (job_start_i.valid) begin
      for (int unsigned u = 0; u < Users; u++) begin
        stride_q[job_start_i.slot][u] <= symbol_stride(
            job_ctx_i[job_start_i.slot].nsc, job_ctx_i[job_start_i.slot].qm[u][QmWidth-1:1]);
      end
    end
  end

  // running offsets: next group start, next symbol of the current group
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_off_q  <= '0;
      symbol_off_q <= '0;
    end else begin
      for (int unsigned s = 0; s < Slots; s++) begin
        if (job_start_i.valid && job_start_i.slot == slot_t'(s)) begin
          group_off_q[s]  <= '0;
          symbol_off_q[s] <= '0;
        end else if (advance_i && slot_i == slot_t'(s)) begin
          symbol_off_q[s][user_i] <= offset_o + off_t'(stride_q[s][user_i]);
          if (first_i) begin
            group_off_q[s][user_i] <= group_off + off_t'(group_step);
          end
        end
      end
    end
  end

  logic unused_cfg;
  assign unused_cfg = ^Cfg;

  // assertions
  advance_outside_start_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    advance_i |-> !job_start_i.valid || job_start_i.slot != slot_i)
  else $error("chunk advanced in the job_start cycle of its slot");

  offset_no_wrap_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    advance_i |-> offset_o <= offset_o + off_t'(stride_q[slot_i][user_i]))
  else $error("running offset wrapped");

  modulation_supported_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    advance_i |-> qm inside {4'd2, 4'd4, 4'd6, 4'd8})
  else $error("chunk of a user with an unsupported modulation order");

endmodule
