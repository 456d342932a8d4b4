module lup_rd_dma_split
  import lup_pkg::*;
#(
  parameter type         walk_seg_t = logic,
  parameter type         order_t    = logic,
  parameter int unsigned StgWidth   = StgAddrWidth,
  parameter int unsigned SeqWidth   = StgWidth + 2,
  parameter int unsigned LenWidth   = 4
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic      [        Slots-1:0] kill_i,
  input  logic                          in_valid_i,
  output logic                          in_ready_o,
  input  walk_seg_t                     in_i,
  input  addr_t                         in_tail_addr_i,
  input  logic      [SegBeatsWidth-1:0] in_tail_beats_i,
  input  logic                          pass_i,
  output walk_seg_t                     seg_o,
  output logic                          burst_valid_o,
  input  logic                          burst_ready_i,
  output addr_t                         burst_addr_o,
  output logic      [     LenWidth-1:0] burst_len_o,
  output slot_t                         burst_slot_o,
  output logic      [     StgWidth-1:0] burst_stg_o,
  output logic                          order_valid_o,
  output order_t                        order_o
);

  localparam int unsigned BeatShift = $clog2(RdDataWidth / 8);
  localparam int unsigned PageShift = $clog2(PageBytes);
  localparam int unsigned PageBeats = (1 << PageShift) / (RdDataWidth / 8);
  localparam int unsigned MaxBurstBeats = 1 << LenWidth;
  localparam int unsigned BeatsWidth = SegBeatsWidth;

  logic active_q;
  walk_seg_t seg_q;
  logic [BeatsWidth-1:0] rem_q;
  logic [StgWidth-1:0] stg_q;
  logic [SeqWidth-1:0] tx_seq_q;

  // a second part read into the words after the first, from an address of its own
  addr_t tail_addr_q;
  logic [BeatsWidth-1:0] tail_beats_q;
  logic part_last;
  logic tail_next;

  logic [BeatsWidth-1:0] page_beats;
  logic [BeatsWidth-1:0] burst_beats;
  logic burst_go;
  logic burst_last;
  logic kill;
  logic close;

  assign page_beats = BeatsWidth'(PageBeats) - BeatsWidth'(seg_q.addr[PageShift-1:BeatShift]);

  always_comb begin
    burst_beats = rem_q;
    if (burst_beats > BeatsWidth'(MaxBurstBeats)) burst_beats = BeatsWidth'(MaxBurstBeats);
    if (burst_beats > page_beats) burst_beats = page_beats;
  end

  // A segment of a killed slot issues no further bursts and closes at once with
  // killed set. It still goes to the order queue, so its reserved words come
  // back through the feeder in ring order.
  assign kill = active_q && !pass_i && kill_i[seg_q.slot];
  assign burst_valid_o = active_q && !pass_i && !kill_i[seg_q.slot];
  assign burst_go = burst_valid_o && burst_ready_i;
  assign part_last = burst_beats == rem_q;
  assign tail_next = tail_beats_q != '0;
  assign burst_last = part_last && !tail_next;
  assign close = (active_q && pass_i) || kill || (burst_go && burst_last);
  assign in_ready_o = !active_q || close;

  assign seg_o = seg_q;
  assign burst_addr_o = seg_q.addr;
  assign burst_len_o = LenWidth'(burst_beats - BeatsWidth'(1));
  assign burst_slot_o = seg_q.slot;
  assign burst_stg_o = stg_q;

  // order queue entry
  always_comb begin
    order_valid_o = close;
    order_o = '0;
    order_o.slot = seg_q.slot;
    order_o.group = seg_q.group;
    order_o.set = seg_q.set;
    order_o.index = seg_q.index;
    order_o.base = seg_q.base;
    order_o.beats = seg_q.beats;
    order_o.killed = kill;
    order_o.end_seq = tx_seq_q + (burst_go ? SeqWidth'(burst_beats) : '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      tx_seq_q <= '0;
      tail_beats_q <= '0;
    end else begin
      if (in_ready_o && in_valid_i) tail_beats_q <= in_tail_beats_i;
      else if (burst_go && part_last) tail_beats_q <= '0;
      if (in_ready_o) active_q <= in_valid_i;
      if (burst_go) tx_seq_q <= tx_seq_q + SeqWidth'(burst_beats);
    end
  end

  // datapath, qualified by active_q
  always_ff @(posedge clk_i) begin
    if (in_ready_o && in_valid_i) begin
      seg_q <= in_i;
      rem_q <= in_i.beats - in_tail_beats_i;
      stg_q <= in_i.base;
      tail_addr_q <= in_tail_addr_i;
    end else if (burst_go && part_last) begin
      seg_q.addr <= tail_addr_q;
      rem_q <= tail_beats_q;
      stg_q <= stg_q + StgWidth'(burst_beats);
    end else if (burst_go) begin
      seg_q.addr <= seg_q.addr + (addr_t'(burst_beats) << BeatShift);
      rem_q <= rem_q - burst_beats;
      stg_q <= stg_q + StgWidth'(burst_beats);
    end
  end

  // assertions
`ifndef SYNTHESIS
  burst_not_empty_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      burst_go |-> burst_beats != '0 && burst_beats <= rem_q)
  else $error("empty burst");

  burst_inside_page_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      burst_valid_o |-> 32'(seg_q.addr[PageShift-1:BeatShift]) + 32'(burst_beats) <= PageBeats)
  else $error("burst crosses a 4 KB boundary");

  // a burst is withdrawn only by a kill of its slot
  burst_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      burst_valid_o && !burst_ready_i
      |=> (burst_valid_o || kill_i[burst_slot_o])
          && $stable(
      {burst_addr_o, burst_len_o, burst_stg_o}
  ))
  else $error("burst changed before its handshake");

  in_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_i
  ))
  else $error("walked segment changed before the splitter took it");

  tail_inside_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && in_ready_o |-> in_tail_beats_i == '0 || in_tail_beats_i < in_i.beats)
  else $error("second part as long as the whole segment");

  close_when_active_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_valid_o |-> active_q)
  else $error("order entry without a segment in the splitter");
`endif

endmodule
