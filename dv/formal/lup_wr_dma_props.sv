module lup_wr_dma_props
  import lup_pkg::*;
#(
  parameter int unsigned MaxOutstanding = 32,
  parameter int unsigned OutCntWidth = $clog2(MaxOutstanding + 1),
  parameter int unsigned InfoWidth = 1 + SlotWidth,
  parameter int unsigned PtrWidth = $clog2(MaxOutstanding),
  parameter int unsigned BeatCntWidth = 3,
  parameter int unsigned MaxBeats = 5
) (
  input logic                              clk_i,
  input logic                              rst_ni,
  input axi_wr_req_t                       axi_wr_req_o,
  /* verilator lint_off UNUSEDSIGNAL */
  input axi_wr_rsp_t                       axi_wr_rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic                              chunk_valid_i,
  input logic                              chunk_ready_o,
  input chunk_t                            chunk_i,
  input logic                              cpl_req_valid_i,
  input logic                              cpl_req_ready_o,
  input cpl_req_t                          cpl_req_i,
  input logic                              aw_load,
  input axi_ax_t                           aw_in,
  input logic        [      InfoWidth-1:0] info_in,
  input logic                              b_valid_q,
  input logic                              info_out_valid,
  input logic        [      InfoWidth-1:0] info_out,
  input logic        [    OutCntWidth-1:0] info_count,
  input logic        [    OutCntWidth-1:0] out_q,
  input logic        [      InfoWidth-1:0] info_mem         [MaxOutstanding],
  input logic        [       PtrWidth-1:0] info_rd_ptr,
  input logic        [       PtrWidth-1:0] info_wr_ptr,
  input logic                              info_in_ready,
  input logic                              aw_out_valid,
  input logic                              aw_in_ready,
  input logic                              aw_skid_valid,
  input axi_ax_t                           aw_skid,
  input logic                              in_valid,
  input logic        [ChunkCountWidth-1:0] in_nbytes,
  input logic                              addr_valid,
  input logic        [ChunkCountWidth-1:0] addr_nbytes,
  input logic                              issue_valid,
  input logic        [ChunkCountWidth-1:0] issue_nbytes,
  input logic        [                1:0] issue_sent,
  input logic        [   BeatCntWidth-1:0] issue_beats,
  input logic        [   BeatCntWidth-1:0] issue_first_beats,
  input logic                              issue_handoff,
  input logic                              pack_valid,
  input logic        [   BeatCntWidth-1:0] pack_beat,
  input logic        [   BeatCntWidth-1:0] pack_beats,
  input logic        [   BeatCntWidth-1:0] pack_first_beats,
  input logic                              w_in_ready,
  input logic                              w_skid_valid,
  input logic                              w_skid_last
);

  localparam int unsigned OpenWidth = OutCntWidth + 1;
  localparam logic [OpenWidth-1:0] MaxOpen = OpenWidth'(MaxOutstanding);

  typedef logic [OpenWidth-1:0] open_t;

  logic aw_done;
  logic w_done;
  logic w_last_done;
  logic b_done;

  assign aw_done     = axi_wr_req_o.aw_valid && axi_wr_rsp_i.aw_ready;
  assign w_done      = axi_wr_req_o.w_valid && axi_wr_rsp_i.w_ready;
  assign w_last_done = w_done && axi_wr_req_o.w.last;
  assign b_done      = axi_wr_rsp_i.b_valid && axi_wr_req_o.b_ready;

  // port counts: accepted AWs and finished W bursts without a response
  open_t aw_open_q;
  open_t wb_open_q;
  logic [7:0] beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_open_q <= '0;
      wb_open_q <= '0;
      beat_q    <= '0;
    end else begin
      aw_open_q <= aw_open_q + open_t'(aw_done) - open_t'(b_done);
      wb_open_q <= wb_open_q + open_t'(w_last_done) - open_t'(b_done);
      if (w_done) begin
        beat_q <= w_last_done ? '0 : beat_q + 1'b1;
      end
    end
  end

  // AWs issued to the skid buffer and not yet accepted, one of them tracked to the port
  logic pick_aw;
  open_t aw_pend_q;
  logic aw_held_q;
  axi_ax_t aw_q;
  open_t aw_ahead_q;

  lup_track_props #(
    .key_t    (axi_ax_t),
    .OpenWidth(OpenWidth)
  ) u_aw_track (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .in_i    (aw_load),
    .in_key_i(aw_in),
    .out_i   (aw_done),
    .pick_i  (pick_aw),
    .open_o  (aw_pend_q),
    .held_o  (aw_held_q),
    .key_o   (aw_q),
    .ahead_o (aw_ahead_q)
  );

  // AWs issued whose W burst has not finished, one of them tracked to its W burst
  logic pick_len;
  open_t w_owed_q;
  logic len_held_q;
  logic [7:0] len_q;
  open_t len_ahead_q;

  lup_track_props #(
    .key_t    (logic [7:0]),
    .OpenWidth(OpenWidth)
  ) u_len_track (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .in_i    (aw_load),
    .in_key_i(aw_in.len),
    .out_i   (w_last_done),
    .pick_i  (pick_len),
    .open_o  (w_owed_q),
    .held_o  (len_held_q),
    .key_o   (len_q),
    .ahead_o (len_ahead_q)
  );

  // burst information loaded and not yet answered, and one tracked burst, whose response must
  // be routed with its own slot and kind
  logic pick_info;
  open_t loads_open_q;
  logic info_held_q;
  logic [InfoWidth-1:0] info_q;
  open_t info_ahead_q;

  lup_track_props #(
    .key_t    (logic [InfoWidth-1:0]),
    .OpenWidth(OpenWidth)
  ) u_info_track (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .in_i    (aw_load),
    .in_key_i(info_in),
    .out_i   (b_valid_q),
    .pick_i  (pick_info),
    .open_o  (loads_open_q),
    .held_o  (info_held_q),
    .key_o   (info_q),
    .ahead_o (info_ahead_q)
  );

  // burst information of the tracked burst in the queue, and the queue and AW buffer accounting
  // that makes the routing properties inductive
  int unsigned info_slot;
  logic [InfoWidth-1:0] info_at_slot;
  logic queue_consistent;
  logic aw_buffer_consistent;

  always_comb begin
    info_slot = int'(info_rd_ptr) + int'(info_ahead_q);
    if (info_slot >= MaxOutstanding) begin
      info_slot = info_slot - MaxOutstanding;
    end
    info_at_slot = info_mem[PtrWidth'(info_slot)];
    queue_consistent = int'(info_count) <= MaxOutstanding
        && (!info_in_ready || int'(info_count) != MaxOutstanding)
        && int'(info_wr_ptr) < MaxOutstanding && int'(info_rd_ptr) < MaxOutstanding
        && (int'(info_wr_ptr) == int'(info_rd_ptr) + int'(info_count)
            || int'(info_wr_ptr) == int'(info_rd_ptr) + int'(info_count) - MaxOutstanding)
        && int'(loads_open_q) == int'(aw_pend_q) + int'(aw_open_q) + int'(b_valid_q);
    aw_buffer_consistent = int'(aw_pend_q) == int'(aw_out_valid) + int'(aw_skid_valid)
        && (!aw_skid_valid || aw_out_valid)
        && (aw_pend_q == '0 || aw_in_ready == !aw_skid_valid);
    if (aw_held_q) begin
      aw_buffer_consistent &= aw_ahead_q < aw_pend_q
          && (aw_ahead_q != '0 || axi_wr_req_o.aw == aw_q)
          && (aw_ahead_q == '0 || aw_skid == aw_q);
    end
  end

  // The AW at the port belongs to the chunk in the issue stage when that chunk has issued at
  // least as many AWs as the skid buffer holds.
  logic aw_waits_own_chunk;

  assign aw_waits_own_chunk = axi_wr_req_o.aw_valid && issue_valid
      && open_t'(issue_sent) >= aw_pend_q;

  // W bursts on their way to the port, oldest first: the beats of the port's current burst
  // already sent, the W buffer's two beats, the packer's chunk and the bursts of the issue stage
  // whose AW is issued. Burst k of this list belongs to the k-th AW issued and not yet finished
  // on W, so its beats must equal that AW's length plus one.
  localparam int unsigned Pieces = 7;
  localparam int unsigned MaxBursts = Pieces;

  int unsigned piece_beats[Pieces];
  logic piece_valid[Pieces];
  logic piece_ends[Pieces];
  int unsigned burst_beats[MaxBursts];
  int unsigned bursts;
  int unsigned partial;
  int unsigned partial_before_pack;
  logic pack_head;
  logic pack_open;
  logic pack_in_first;
  logic stages_consistent;
  logic pack_consistent;
  logic w_buffer_consistent;
  logic bursts_consistent;

  always_comb begin
    pack_head = pack_beat == '0 || pack_beat == pack_first_beats;
    pack_open = pack_valid && !pack_head;
    pack_in_first = pack_beat < pack_first_beats;

    piece_valid[0] = beat_q != '0;
    piece_beats[0] = int'(beat_q);
    piece_ends[0] = 1'b0;
    piece_valid[1] = axi_wr_req_o.w_valid;
    piece_beats[1] = 1;
    piece_ends[1] = axi_wr_req_o.w.last;
    piece_valid[2] = w_skid_valid;
    piece_beats[2] = 1;
    piece_ends[2] = w_skid_last;
    piece_valid[3] = pack_valid;
    piece_beats[3] = pack_in_first ? int'(pack_first_beats) - int'(pack_beat)
                                   : int'(pack_beats) - int'(pack_beat);
    piece_ends[3] = 1'b1;
    piece_valid[4] = pack_valid && pack_in_first && pack_first_beats != pack_beats;
    piece_beats[4] = int'(pack_beats) - int'(pack_first_beats);
    piece_ends[4] = 1'b1;
    piece_valid[5] = issue_valid && issue_sent != '0;
    piece_beats[5] = int'(issue_first_beats);
    piece_ends[5] = 1'b1;
    piece_valid[6] = issue_valid && issue_sent == 2'd2;
    piece_beats[6] = int'(issue_beats) - int'(issue_first_beats);
    piece_ends[6] = 1'b1;

    bursts = 0;
    partial = 0;
    partial_before_pack = 0;
    for (int i = 0; i < MaxBursts; i++) begin
      burst_beats[i] = 0;
    end
    for (int i = 0; i < Pieces; i++) begin
      if (i == 3) begin
        partial_before_pack = partial;
      end
      if (piece_valid[i]) begin
        partial += piece_beats[i];
        if (piece_ends[i]) begin
          burst_beats[bursts] = partial;
          bursts += 1;
          partial = 0;
        end
      end
    end

    // every chunk on its way holds 1 to ChunkBytes bytes, and a chunk's bursts have their AWs
    // loaded one by one
    stages_consistent = (!in_valid || (in_nbytes != '0 && in_nbytes <= ChunkBytes))
        && (!addr_valid || (addr_nbytes != '0 && addr_nbytes <= ChunkBytes))
        && (!issue_valid || (issue_nbytes != '0 && issue_nbytes <= ChunkBytes
            && issue_sent <= (issue_first_beats == issue_beats ? 2'd1 : 2'd2)))
        && (issue_valid || issue_sent == '0);

    // the packer's beat and burst counts stay inside its chunk
    pack_consistent = !pack_valid
        || (pack_first_beats != '0 && pack_first_beats <= pack_beats
            && pack_beats <= MaxBeats && pack_beat < pack_beats);

    w_buffer_consistent = (!w_skid_valid || axi_wr_req_o.w_valid) && (!w_skid_valid || !w_in_ready);

    // a burst that the packer has begun continues there, every other one is whole
    bursts_consistent = (partial_before_pack != 0) == pack_open
        && bursts == int'(w_owed_q)
        && int'(w_owed_q) + int'(wb_open_q) == int'(aw_pend_q) + int'(aw_open_q);
    for (int i = 0; i < MaxBursts; i++) begin
      if (i < bursts) begin
        bursts_consistent &= burst_beats[i] != 0 && burst_beats[i] <= MaxBeats;
      end
    end
    if (len_held_q) begin
      bursts_consistent &= len_ahead_q < w_owed_q && burst_beats[len_ahead_q] == int'(len_q) + 1;
    end
  end

  lup_reset_props u_reset (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .settled_o()
  );

`ifdef FORMAL
  localparam int unsigned PageOffsetWidth = $clog2(PageBytes);

  // pick_aw, pick_len and pick_info stay undriven, so the proof chooses the tracked bursts freely
  logic chunk_stall_q;
  logic cpl_stall_q;
  logic [$bits(chunk_t)-ChunkBytes*8-1:0] chunk_head_q;
  logic [PageOffsetWidth-1:0] cpl_offset_q;

  always @(posedge clk_i) begin
    chunk_stall_q <= rst_ni && chunk_valid_i && !chunk_ready_o;
    cpl_stall_q   <= rst_ni && cpl_req_valid_i && !cpl_req_ready_o;
    chunk_head_q  <= chunk_i[$bits(chunk_t)-1:ChunkBytes*8];
    cpl_offset_q  <= cpl_req_i.addr[PageOffsetWidth-1:0];
  end

  // sources hold their requests, and the memory answers only a burst whose data it has taken
  always_comb begin
    if (rst_ni) begin
      if (chunk_stall_q) begin
        assume (chunk_valid_i && chunk_i[$bits(chunk_t)-1:ChunkBytes*8] == chunk_head_q);
      end
      if (chunk_valid_i && !chunk_i.eoj) begin
        assume (chunk_i.nbytes != '0 && chunk_i.nbytes <= ChunkCountWidth'(ChunkBytes));
      end
      if (cpl_stall_q) begin
        assume (cpl_req_valid_i && cpl_req_i.addr[PageOffsetWidth-1:0] == cpl_offset_q);
      end
      if (cpl_req_valid_i) begin
        assume (cpl_req_i.addr[$clog2(CplBytes)-1:0] == '0);
      end
      if (axi_wr_rsp_i.b_valid) begin
        assume (wb_open_q != '0 && aw_open_q != '0);
      end
    end
  end

  // Every proof carries the accounting of the stages, queues and W bursts, which makes its
  // properties inductive. PROVE_ORDER, PROVE_LENGTH and PROVE_ROUTE add their own properties.
  // PROPERTIES_ONLY leaves the accounting out, so that a planted fault must fail a property.
  always_comb begin
    if (rst_ni) begin
`ifndef PROPERTIES_ONLY
      // outstanding bursts never above the limit, and the design counts them exactly
      assert (aw_open_q <= MaxOpen);
      assert (open_t'(out_q) == aw_open_q);
      assert (open_t'(info_count) == loads_open_q);
      assert (queue_consistent);
      assert (aw_buffer_consistent);
      assert (stages_consistent);
      assert (pack_consistent);
      assert (w_buffer_consistent);
      assert (bursts_consistent);
`endif
`ifdef PROVE_ORDER
      // no W beat before its AW is issued
      if (axi_wr_req_o.w_valid) begin
        assert (w_owed_q != '0);
      end

      // AWs reach the port in the order issued, unchanged
      if (aw_held_q && aw_ahead_q == '0) begin
        assert (axi_wr_req_o.aw_valid && axi_wr_req_o.aw == aw_q);
      end

      // An AW waiting at the port has its W burst handed on, unless older beats fill the packer
      // or the outstanding limit holds back the chunk's second AW. Neither waits for AWREADY.
      if (aw_waits_own_chunk) begin
        assert (issue_handoff || pack_valid || !info_in_ready);
      end
`endif
`ifdef PROVE_LENGTH
      // every W burst has AWLEN + 1 beats
      if (w_done && len_held_q && len_ahead_q == '0) begin
        assert (axi_wr_req_o.w.last ? beat_q == len_q : beat_q < len_q);
      end
`endif
`ifdef PROVE_ROUTE
      // the tracked burst's entry sits at its place in the queue
      if (info_held_q) begin
        assert (int'(info_ahead_q) < int'(info_count) && info_at_slot == info_q);
      end

      // every response is routed with the slot and kind of its own burst
      if (b_valid_q) begin
        assert (info_out_valid);
      end
      if (b_valid_q && info_held_q && info_ahead_q == '0) begin
        assert (info_out == info_q);
      end
`endif
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (w_last_done && len_held_q && len_ahead_q == '0 && len_q != '0);
      cover (b_valid_q && info_held_q && info_ahead_q == '0 && info_q[SlotWidth-1:0] != '0);
      cover (aw_open_q == MaxOpen);
      cover (w_last_done && !aw_done && aw_open_q <= wb_open_q);
      cover (aw_waits_own_chunk && axi_wr_rsp_i.w_ready && !axi_wr_rsp_i.aw_ready && pack_valid);
    end
  end
`else
  // a different burst is tracked every few bursts in the simulator
  logic [2:0] pick_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_count_q <= '0;
    end else begin
      pick_count_q <= pick_count_q + 3'(aw_done) + 3'(aw_load);
    end
  end

  assign pick_aw   = pick_count_q[1];
  assign pick_len  = pick_count_q == '0;
  assign pick_info = pick_count_q[0];

  int unsigned aw_checked = 0;
  int unsigned len_checked = 0;
  int unsigned info_checked = 0;

  // counted across resets, for the report at the end
  always @(posedge clk_i) begin
    if (rst_ni && aw_done && aw_held_q && aw_ahead_q == '0) begin
      aw_checked <= aw_checked + 1;
    end
    if (rst_ni && w_last_done && len_held_q && len_ahead_q == '0) begin
      len_checked <= len_checked + 1;
    end
    if (rst_ni && b_valid_q && info_held_q && info_ahead_q == '0) begin
      info_checked <= info_checked + 1;
    end
  end

  // a run that never reached a tracked burst has not exercised the properties
  final begin
    $display("write DMA properties: %0d AWs, %0d burst lengths and %0d response routes checked",
             aw_checked, len_checked, info_checked);
    if (aw_checked == 0 || len_checked == 0 || info_checked == 0) begin
      $error("no tracked burst completed");
    end
  end

  // verilog_format: off
  aw_open_bounded_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_open_q <= MaxOpen);

  out_count_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    open_t'(out_q) == aw_open_q);

  info_count_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    open_t'(info_count) == loads_open_q);

  w_after_aw_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_wr_req_o.w_valid |-> w_owed_q != '0);

  aw_in_order_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_held_q && aw_ahead_q == '0 |-> axi_wr_req_o.aw_valid && axi_wr_req_o.aw == aw_q);

  w_not_behind_aw_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_waits_own_chunk |-> issue_handoff || pack_valid || !info_in_ready);

  w_burst_length_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_done && len_held_q && len_ahead_q == '0 |->
    (axi_wr_req_o.w.last ? beat_q == len_q : beat_q < len_q));

  b_info_present_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_valid_q |-> info_out_valid);

  b_routed_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_valid_q && info_held_q && info_ahead_q == '0 |-> info_out == info_q);

  queue_consistent_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    queue_consistent);

  aw_buffer_consistent_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_buffer_consistent);

  tracked_in_queue_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    info_held_q |-> int'(info_ahead_q) < int'(info_count) && info_at_slot == info_q);

  stages_consistent_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    stages_consistent);

  pack_consistent_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    pack_consistent);

  w_buffer_consistent_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_buffer_consistent);

  bursts_consistent_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    bursts_consistent);

  // the bench must keep the assumptions of the proof
  b_after_w_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_wr_rsp_i.b_valid |-> wb_open_q != '0 && aw_open_q != '0);

  chunk_held_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    chunk_valid_i && !chunk_ready_o |=> chunk_valid_i && $stable(chunk_i));

  cpl_held_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_req_valid_i && !cpl_req_ready_o |=> cpl_req_valid_i && $stable(cpl_req_i));
  // verilog_format: on
`endif

endmodule
