module lup_job_engine_cpl
  import lup_pkg::*;
(
  input  logic                                             clk_i,
  input  logic                                             rst_ni,
  // ring registers
  input  addr_t                                            cq_base_i,
  input  logic        [RingIdxWidth-1:0]                   cq_head_i,
  input  logic                                             cq_tail_write_i,
  input  logic        [RingIdxWidth-1:0]                   index_wdata_i,
  // finished jobs
  input  logic        [       Slots-1:0]                   slot_done_i,
  input  job_status_e [       Slots-1:0]                   slot_status_i,
  input  desc_error_e [       Slots-1:0]                   slot_detail_i,
  input  logic        [       Slots-1:0][RingIdxWidth-1:0] slot_index_i,
  input  logic        [       Slots-1:0][ CookieWidth-1:0] slot_cookie_i,
  input  logic        [       Slots-1:0][   StatWidth-1:0] saturations_i,
  input  logic        [       Slots-1:0][   StatWidth-1:0] floors_i,
  input  logic        [       Slots-1:0][   StatWidth-1:0] gated_i,
  // engine state
  output slot_t                                            slot_o,
  output logic                                             busy_o,
  output logic                                             blocked_o,
  output logic                                             response_o,
  output logic                                             ok_o,
  output logic                                             error_o,
  output logic                                             cq_full_o,
  output logic        [RingIdxWidth-1:0]                   cq_tail_o,
  // last entry written
  output logic        [ApbDataWidth-1:0]                   last_status_o,
  output logic        [   StatWidth-1:0]                   last_saturations_o,
  output logic        [   StatWidth-1:0]                   last_floors_o,
  output logic        [   StatWidth-1:0]                   last_gated_o,
  output logic        [   StatWidth-1:0]                   last_sequence_o,
  output logic        [ CookieWidth-1:0]                   last_cookie_o,
  // entry writes
  output logic                                             cpl_req_valid_o,
  input  logic                                             cpl_req_ready_i,
  output cpl_req_t                                         cpl_req_o,
  input  logic                                             cpl_rsp_valid_i,
  input  logic                                             cpl_rsp_err_i
);

  localparam int unsigned ByteWidth = 8;
  localparam int unsigned CplAlign = $clog2(CplBytes);
  localparam int unsigned SequenceHalf = StatWidth / 2;

  // last status register fields
  localparam int unsigned LastDetailLsb = 8;
  localparam int unsigned LastIndexLsb = 16;
  localparam int unsigned LastValidBit = 31;

  typedef enum logic [1:0] {
    CplIdle,
    CplReq,
    CplWait
  } cpl_state_e;

  typedef struct packed {
    logic [StatWidth-1:0]   reserved1;
    logic [StatWidth-1:0]   sequence_number;
    logic [StatWidth-1:0]   gated;
    logic [StatWidth-1:0]   floors;
    logic [StatWidth-1:0]   saturations;
    logic [ByteWidth-1:0]   reserved0;
    logic [ByteWidth-1:0]   index;
    logic [ByteWidth-1:0]   detail;
    job_status_e            status;
    logic [CookieWidth-1:0] cookie;
  } cpl_entry_t;

  typedef struct packed {
    logic [StatWidth-1:0]   sequence_number;
    logic [StatWidth-1:0]   gated;
    logic [StatWidth-1:0]   floors;
    logic [StatWidth-1:0]   saturations;
    logic [ByteWidth-1:0]   index;
    logic [ByteWidth-1:0]   detail;
    job_status_e            status;
    logic [CookieWidth-1:0] cookie;
  } last_t;

  cpl_state_e                    cpl_state_q;
  slot_t                         cpl_slot_q;
  logic       [RingIdxWidth-1:0] cq_tail_q;
  logic       [   StatWidth-1:0] sequence_q;
  last_t                         last_q;
  logic                          last_valid_q;
  addr_t                         cpl_addr_q;
  cpl_entry_t                    cpl_entry_q;

  logic                          head_done;
  logic                          cq_full;
  logic                          cpl_wait;
  logic                          cpl_response;
  logic                          cpl_ok;
  logic                          cpl_compose;
  addr_t                         cpl_addr;
  logic                          cpl_addr_settled;

  assign head_done = slot_done_i[cpl_slot_q];
  assign cq_full = (cq_tail_q + 1'b1) == cq_head_i;
  assign cpl_wait = (cpl_state_q == CplWait);
  assign cpl_response = cpl_wait && cpl_rsp_valid_i;
  assign cpl_ok = cpl_response && !cpl_rsp_err_i;
  assign cpl_compose = (cpl_state_q == CplIdle) && head_done && !cq_full && cpl_addr_settled;

  // entry address of the tail
  lup_job_engine_ring_addr #(
    .EntryBytes(CplBytes)
  ) u_cpl_addr (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .base_i   (cq_base_i),
    .index_i  (cq_tail_q),
    .addr_o   (cpl_addr),
    .settled_o(cpl_addr_settled)
  );

  // The sequence increment is prepared over two cycles, and entries are
  // composed at least three cycles apart.
  logic [ StatWidth-1:0] sequence_next_q;
  logic [SequenceHalf:0] sequence_low_inc_q;

  always_ff @(posedge clk_i) begin
    sequence_low_inc_q <= (SequenceHalf + 1)'(sequence_q[SequenceHalf-1:0]) + 1'b1;
    sequence_next_q <= {
      sequence_q[StatWidth-1:SequenceHalf] + SequenceHalf'(sequence_low_inc_q[SequenceHalf]),
      sequence_low_inc_q[SequenceHalf-1:0]
    };
  end

  // entry writes and the last entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_state_q <= CplIdle;
      cpl_slot_q <= '0;
      cq_tail_q <= '0;
      sequence_q <= '0;
      last_valid_q <= 1'b0;
      last_q <= '0;
    end else begin
      unique case (cpl_state_q)
        CplIdle: begin
          if (cpl_compose) begin
            cpl_state_q <= CplReq;
            sequence_q  <= sequence_next_q;
          end
        end
        CplReq: begin
          if (cpl_req_ready_i) begin
            cpl_state_q <= CplWait;
          end
        end
        CplWait: begin
          if (cpl_response) begin
            cpl_state_q <= CplIdle;
            cpl_slot_q  <= cpl_slot_q + 1'b1;
          end
        end
        default: cpl_state_q <= CplIdle;
      endcase

      if (cpl_ok) begin
        cq_tail_q <= cq_tail_q + 1'b1;
        last_q.sequence_number <= cpl_entry_q.sequence_number;
        last_q.gated <= cpl_entry_q.gated;
        last_q.floors <= cpl_entry_q.floors;
        last_q.saturations <= cpl_entry_q.saturations;
        last_q.index <= cpl_entry_q.index;
        last_q.detail <= cpl_entry_q.detail;
        last_q.status <= cpl_entry_q.status;
        last_q.cookie <= cpl_entry_q.cookie;
        last_valid_q <= 1'b1;
      end else if (cq_tail_write_i) begin
        cq_tail_q <= index_wdata_i;
      end
    end
  end

  // entry contents
  always_ff @(posedge clk_i) begin
    if (cpl_compose) begin
      cpl_addr_q <= cpl_addr;
      cpl_entry_q <= '0;
      cpl_entry_q.cookie <= slot_cookie_i[cpl_slot_q];
      cpl_entry_q.status <= slot_status_i[cpl_slot_q];
      cpl_entry_q.detail <= slot_detail_i[cpl_slot_q];
      cpl_entry_q.index <= ByteWidth'(slot_index_i[cpl_slot_q]);
      cpl_entry_q.sequence_number <= sequence_q;
      if (slot_status_i[cpl_slot_q] != StatusDescError) begin
        cpl_entry_q.saturations <= saturations_i[cpl_slot_q];
        cpl_entry_q.floors <= floors_i[cpl_slot_q];
        cpl_entry_q.gated <= gated_i[cpl_slot_q];
      end
    end
  end

  // last entry views
  always_comb begin
    last_status_o = '0;
    last_status_o[ByteWidth-1:0] = last_q.status;
    last_status_o[LastDetailLsb+:ByteWidth] = last_q.detail;
    last_status_o[LastIndexLsb+:ByteWidth] = last_q.index;
    last_status_o[LastValidBit] = last_valid_q;
  end

  assign last_saturations_o = last_q.saturations;
  assign last_floors_o = last_q.floors;
  assign last_gated_o = last_q.gated;
  assign last_sequence_o = last_q.sequence_number;
  assign last_cookie_o = last_q.cookie;

  // outputs
  assign slot_o = cpl_slot_q;
  assign busy_o = (cpl_state_q != CplIdle);
  assign blocked_o = (cpl_state_q == CplIdle) && head_done && cq_full;
  assign response_o = cpl_response;
  assign ok_o = cpl_ok;
  assign error_o = cpl_response && cpl_rsp_err_i;
  assign cq_full_o = cq_full;
  assign cq_tail_o = cq_tail_q;
  assign cpl_req_valid_o = (cpl_state_q == CplReq);

  always_comb begin
    cpl_req_o.addr = cpl_addr_q;
    cpl_req_o.data = cpl_entry_q;
  end

  // assertions
  // verilog_format: off
  cpl_req_held_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_req_valid_o && !cpl_req_ready_i |=> cpl_req_valid_o && $stable(cpl_req_o));

  cpl_addr_of_tail_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_req_valid_o |-> cpl_req_o.addr == cq_base_i + (addr_t'(cq_tail_q) << CplAlign));

  cpl_rsp_expected_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_rsp_valid_i |-> cpl_wait);

  cpl_of_finished_slot_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_state_q != CplIdle |-> slot_done_i[cpl_slot_q]);

  sequence_prepared_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_compose |-> sequence_next_q == sequence_q + 1'b1);
  // verilog_format: on

endmodule
