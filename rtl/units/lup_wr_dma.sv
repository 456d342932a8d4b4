module lup_wr_dma
  import lup_pkg::*;
#(
  parameter cfg_t Cfg          = CfgFr2,
  parameter type  axi_wr_req_t = lup_pkg::axi_wr_req_t,
  parameter type  axi_wr_rsp_t = lup_pkg::axi_wr_rsp_t
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  output axi_wr_req_t                axi_wr_req_o,
  input  axi_wr_rsp_t                axi_wr_rsp_i,
  input  job_ctx_array_t             job_ctx_i,
  input  job_start_t                 job_start_i,
  input  logic           [Slots-1:0] kill_i,
  input  logic                       chunk_valid_i,
  output logic                       chunk_ready_o,
  input  chunk_t                     chunk_i,
  input  logic                       cpl_req_valid_i,
  output logic                       cpl_req_ready_o,
  input  cpl_req_t                   cpl_req_i,
  output logic                       cpl_rsp_valid_o,
  output logic                       cpl_rsp_err_o,
  input  logic                       cpl_hold_i,
  output logic           [Slots-1:0] eoj_o,
  output logic           [Slots-1:0] idle_o,
  output logic           [Slots-1:0] err_o,
  output logic                       act_o
);

  localparam int unsigned MaxOutstanding = int'(Cfg.wr_outstanding);
  localparam int unsigned OutCntWidth = $clog2(MaxOutstanding + 1);
  localparam int unsigned BeatBytes = WrDataWidth / 8;
  localparam int unsigned BeatOffWidth = $clog2(BeatBytes);
  localparam int unsigned MaxBeats = (ChunkBytes + 2 * BeatBytes - 2) / BeatBytes;
  localparam int unsigned BeatCntWidth = $clog2(MaxBeats + 1);
  localparam int unsigned PageWidth = $clog2(PageBytes);
  localparam int unsigned PageBeats = (1 << PageWidth) / BeatBytes;
  localparam int unsigned PageBeatWidth = PageWidth - BeatOffWidth;
  localparam int unsigned SpanWidth = $clog2(ChunkBytes + BeatBytes);
  localparam int unsigned OffWidth = NscWidth + SymWidth + 4;
  localparam int unsigned MaxSlotChunks = 3;
  localparam int unsigned SlotChunkWidth = $clog2(MaxSlotChunks + 2);
  localparam int unsigned CplOffWidth = $clog2(CplBytes);
  localparam logic [2:0] AwSize = 3'(BeatOffWidth);

  typedef logic [BeatCntWidth-1:0] beat_cnt_t;
  typedef logic [ChunkBytes-1:0][7:0] chunk_bytes_t;
  typedef logic [OutCntWidth-1:0] out_cnt_t;
  typedef logic [SlotChunkWidth-1:0] slot_chunk_t;

  // one entry per issued burst, in AW order, to route its response
  typedef struct packed {
    logic  cpl;
    slot_t slot;
  } burst_info_t;

  // ingest
  logic in_valid_q;
  slot_t in_slot_q;
  logic [UserIdxWidth-1:0] in_user_q;
  logic in_first_q;
  logic [ChunkCountWidth-1:0] in_nbytes_q;
  chunk_bytes_t in_bytes_q;
  logic in_take;
  logic in_drop;
  logic in_leave;
  logic [OffWidth-1:0] in_offset;

  // address add
  logic addr_valid_q;
  addr_t addr_base_q;
  logic [OffWidth-1:0] addr_off_q;
  slot_t addr_slot_q;
  logic [ChunkCountWidth-1:0] addr_nbytes_q;
  chunk_bytes_t addr_bytes_q;
  logic addr_ready;
  addr_t addr_sum;

  // burst issue
  logic issue_valid_q;
  logic issue_cpl_q;
  slot_t issue_slot_q;
  addr_t issue_addr_q;
  logic [ChunkCountWidth-1:0] issue_nbytes_q;
  chunk_bytes_t issue_bytes_q;
  logic [1:0] issue_sent_q;
  logic issue_load;
  logic issue_drop;
  logic cpl_held;
  logic issue_handoff;
  logic issue_leave;
  logic [SpanWidth-1:0] issue_span;
  beat_cnt_t issue_beats;
  logic [PageBeatWidth:0] issue_room;
  logic issue_split;
  beat_cnt_t issue_first_beats;
  logic [1:0] issue_bursts;
  logic issue_last_aw;
  logic issue_aws_done;

  // AW and burst info
  logic aw_load;
  logic aw_in_ready;
  axi_ax_t aw_in;
  axi_ax_t aw_out;
  logic aw_out_valid;
  logic aw_done;
  logic info_in_ready;
  logic info_out_valid;
  burst_info_t info_in;
  burst_info_t info_out;
  out_cnt_t info_count;

  // W
  logic pack_ready;
  logic pack_w_valid;
  logic pack_w_ready;
  axi_w_t pack_w;
  axi_w_t w_out;
  logic w_out_valid;

  // B
  logic b_done;
  logic b_valid_q;
  logic b_err_q;
  out_cnt_t out_q;

  // slot tracking
  slot_chunk_t [Slots-1:0] slot_chunks_q;
  out_cnt_t [Slots-1:0] slot_bursts_q;
  logic [Slots-1:0] eoj_q;
  logic [Slots-1:0] err_q;
  logic cpl_rsp_valid_q;
  logic cpl_rsp_err_q;

  // ingest stage
  assign in_take = chunk_valid_i && chunk_ready_o;
  assign in_drop = kill_i[in_slot_q];
  assign in_leave = in_valid_q && (in_drop || addr_ready);
  assign chunk_ready_o = !in_valid_q || in_leave;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q  <= 1'b0;
      in_slot_q   <= '0;
      in_user_q   <= '0;
      in_first_q  <= 1'b0;
      in_nbytes_q <= '0;
    end else if (chunk_ready_o) begin
      in_valid_q <= chunk_valid_i && !chunk_i.eoj;
      if (chunk_valid_i && !chunk_i.eoj) begin
        in_slot_q   <= chunk_i.slot;
        in_user_q   <= chunk_i.user;
        in_first_q  <= chunk_i.symbol == '0;
        in_nbytes_q <= chunk_i.nbytes;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_take && !chunk_i.eoj) begin
      in_bytes_q <= chunk_i.bytes;
    end
  end

  lup_wr_dma_offset #(
    .Cfg     (Cfg),
    .OffWidth(OffWidth)
  ) u_offset (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .job_ctx_i  (job_ctx_i),
    .job_start_i(job_start_i),
    .slot_i     (in_slot_q),
    .user_i     (in_user_q),
    .first_i    (in_first_q),
    .advance_i  (in_leave && !in_drop),
    .offset_o   (in_offset)
  );

  // address stage
  assign addr_ready = !addr_valid_q || (issue_load && !cpl_req_valid_i);
  assign addr_sum   = addr_base_q + addr_t'(addr_off_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_valid_q  <= 1'b0;
      addr_slot_q   <= '0;
      addr_nbytes_q <= '0;
    end else if (addr_ready) begin
      addr_valid_q <= in_valid_q && !in_drop;
      if (in_valid_q && !in_drop) begin
        addr_slot_q   <= in_slot_q;
        addr_nbytes_q <= in_nbytes_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (addr_ready && in_valid_q && !in_drop) begin
      addr_base_q  <= job_ctx_i[in_slot_q].llr_base[in_user_q];
      addr_off_q   <= in_offset;
      addr_bytes_q <= in_bytes_q;
    end
  end

  // issue stage: completion entries take priority over chunks
  assign issue_load = !issue_valid_q || issue_leave;
  assign cpl_req_ready_o = issue_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q  <= 1'b0;
      issue_cpl_q    <= 1'b0;
      issue_slot_q   <= '0;
      issue_nbytes_q <= '0;
      issue_sent_q   <= '0;
    end else if (issue_load) begin
      issue_valid_q <= cpl_req_valid_i || addr_valid_q;
      issue_sent_q  <= '0;
      if (cpl_req_valid_i) begin
        issue_cpl_q    <= 1'b1;
        issue_nbytes_q <= ChunkCountWidth'(CplBytes);
      end else if (addr_valid_q) begin
        issue_cpl_q    <= 1'b0;
        issue_slot_q   <= addr_slot_q;
        issue_nbytes_q <= addr_nbytes_q;
      end
    end else if (aw_load) begin
      issue_sent_q <= issue_sent_q + 2'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_load) begin
      if (cpl_req_valid_i) begin
        issue_addr_q  <= cpl_req_i.addr;
        issue_bytes_q <= chunk_bytes_t'(cpl_req_i.data);
      end else if (addr_valid_q) begin
        issue_addr_q  <= addr_sum;
        issue_bytes_q <= addr_bytes_q;
      end
    end
  end

  // beats of the chunk and the split at the 4 KB page end
  assign issue_span = SpanWidth'(issue_addr_q[BeatOffWidth-1:0]) + SpanWidth'(issue_nbytes_q)
                    + SpanWidth'(BeatBytes - 1);
  assign issue_beats = beat_cnt_t'(issue_span >> BeatOffWidth);
  assign issue_room = (PageBeatWidth + 1)'(PageBeats)
                    - (PageBeatWidth + 1)'(issue_addr_q[PageWidth-1:BeatOffWidth]);
  assign issue_split = issue_room < (PageBeatWidth + 1)'(issue_beats);
  assign issue_first_beats = issue_split ? beat_cnt_t'(issue_room) : issue_beats;
  assign issue_bursts = issue_split ? 2'd2 : 2'd1;

  // An entry that reaches the issue stage with the ring full waits there before its AW, because
  // AWVALID cannot be withdrawn once raised.
  assign cpl_held = issue_valid_q && issue_cpl_q && issue_sent_q == '0 && cpl_hold_i;

  // a killed chunk is dropped only before its first AW
  assign issue_drop = issue_valid_q && !issue_cpl_q && issue_sent_q == '0 && kill_i[issue_slot_q];
  assign aw_load = issue_valid_q && !issue_drop && issue_sent_q != issue_bursts
                 && aw_in_ready && info_in_ready && !cpl_held;
  assign issue_last_aw = aw_load && issue_sent_q + 2'd1 == issue_bursts;
  assign issue_aws_done = issue_sent_q == issue_bursts || issue_last_aw;

  // A chunk goes to the pack only once the AW skid buffer has taken all of its AWs. Its W bursts
  // then follow AW order without waiting for AWREADY, which a subordinate may hold until WVALID.
  assign issue_handoff = issue_valid_q && !issue_drop && issue_aws_done && pack_ready;
  assign issue_leave = issue_drop || issue_handoff;

  always_comb begin
    aw_in       = '0;
    aw_in.size  = AwSize;
    aw_in.burst = AxiBurstIncr;
    if (issue_sent_q == '0) begin
      aw_in.addr = {issue_addr_q[AddrWidth-1:BeatOffWidth], BeatOffWidth'(0)};
      aw_in.len  = 8'(issue_first_beats - beat_cnt_t'(1));
    end else begin
      aw_in.addr = {
        issue_addr_q[AddrWidth-1:PageWidth] + (AddrWidth - PageWidth)'(1), PageWidth'(0)
      };
      aw_in.len = 8'(beat_cnt_t'(issue_beats - issue_first_beats - beat_cnt_t'(1)));
    end
  end

  assign info_in.cpl  = issue_cpl_q;
  assign info_in.slot = issue_slot_q;

  lup_skid #(
    .data_t(axi_ax_t)
  ) u_aw_skid (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (aw_load),
    .in_ready_o (aw_in_ready),
    .in_data_i  (aw_in),
    .out_valid_o(aw_out_valid),
    .out_ready_i(axi_wr_rsp_i.aw_ready),
    .out_data_o (aw_out)
  );

  lup_fifo #(
    .Depth (MaxOutstanding),
    .data_t(burst_info_t)
  ) u_info_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (aw_load),
    .in_ready_o (info_in_ready),
    .in_data_i  (info_in),
    .out_valid_o(info_out_valid),
    .out_ready_i(b_valid_q),
    .out_data_o (info_out),
    .count_o    (info_count)
  );

  assign aw_done = aw_out_valid && axi_wr_rsp_i.aw_ready;

  // W beats
  lup_wr_dma_pack #(
    .w_t     (axi_w_t),
    .MaxBeats(MaxBeats)
  ) u_pack (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .load_i       (issue_handoff),
    .ready_o      (pack_ready),
    .bytes_i      (issue_bytes_q),
    .offset_i     (issue_addr_q[BeatOffWidth-1:0]),
    .nbytes_i     (issue_nbytes_q),
    .beats_i      (issue_beats),
    .first_beats_i(issue_first_beats),
    .w_valid_o    (pack_w_valid),
    .w_ready_i    (pack_w_ready),
    .w_o          (pack_w)
  );

  lup_skid #(
    .data_t(axi_w_t)
  ) u_w_skid (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (pack_w_valid),
    .in_ready_o (pack_w_ready),
    .in_data_i  (pack_w),
    .out_valid_o(w_out_valid),
    .out_ready_i(axi_wr_rsp_i.w_ready),
    .out_data_o (w_out)
  );

  // responses are accepted from the first cycle out of reset
  logic b_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_ready_q <= 1'b0;
    end else begin
      b_ready_q <= 1'b1;
    end
  end

  always_comb begin
    axi_wr_req_o          = '0;
    axi_wr_req_o.aw       = aw_out;
    axi_wr_req_o.aw_valid = aw_out_valid;
    axi_wr_req_o.w        = w_out;
    axi_wr_req_o.w_valid  = w_out_valid;
    axi_wr_req_o.b_ready  = b_ready_q;
  end

  // B responses, always accepted and registered before they are routed
  assign b_done = axi_wr_rsp_i.b_valid && b_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_err_q   <= 1'b0;
    end else begin
      b_valid_q <= b_done;
      b_err_q   <= b_done && axi_wr_rsp_i.b.resp[AxiRespErrorBit];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
    end else if (aw_done != b_done) begin
      out_q <= aw_done ? out_q + out_cnt_t'(1) : out_q - out_cnt_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_rsp_valid_q <= 1'b0;
      cpl_rsp_err_q   <= 1'b0;
    end else begin
      cpl_rsp_valid_q <= b_valid_q && info_out.cpl;
      cpl_rsp_err_q   <= b_valid_q && info_out.cpl && b_err_q;
    end
  end

  assign cpl_rsp_valid_o = cpl_rsp_valid_q;
  assign cpl_rsp_err_o = cpl_rsp_err_q;
  // a held entry restarts the watchdog, as a finished job waiting for room does
  assign act_o = b_valid_q || cpl_held;

  // per-slot state
  logic [Slots-1:0] chunk_add;
  logic [Slots-1:0] chunk_sub_in;
  logic [Slots-1:0] chunk_sub_issue;
  logic [Slots-1:0] burst_add;
  logic [Slots-1:0] burst_sub;

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      chunk_add[s] = in_take && !chunk_i.eoj && chunk_i.slot == slot_t'(s);
      chunk_sub_in[s] = in_valid_q && in_drop && in_slot_q == slot_t'(s);
      chunk_sub_issue[s] = (issue_drop || (issue_last_aw && !issue_cpl_q))
                         && issue_slot_q == slot_t'(s);
      burst_add[s] = aw_load && !issue_cpl_q && issue_slot_q == slot_t'(s);
      burst_sub[s] = b_valid_q && !info_out.cpl && info_out.slot == slot_t'(s);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_chunks_q <= '0;
      slot_bursts_q <= '0;
      eoj_q         <= '0;
      err_q         <= '0;
    end else begin
      for (int unsigned s = 0; s < Slots; s++) begin
        slot_chunks_q[s] <= slot_chunks_q[s] + slot_chunk_t'(chunk_add[s])
                          - slot_chunk_t'(chunk_sub_in[s]) - slot_chunk_t'(chunk_sub_issue[s]);
        slot_bursts_q[s] <= slot_bursts_q[s] + out_cnt_t'(burst_add[s]) - out_cnt_t'(burst_sub[s]);
        if (job_start_i.valid && job_start_i.slot == slot_t'(s)) begin
          eoj_q[s] <= 1'b0;
          err_q[s] <= 1'b0;
        end else begin
          if (in_take && chunk_i.eoj && chunk_i.slot == slot_t'(s)) begin
            eoj_q[s] <= 1'b1;
          end
          if (burst_sub[s] && b_err_q) begin
            err_q[s] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      idle_o[s] = slot_chunks_q[s] == '0 && slot_bursts_q[s] == '0;
    end
  end

  assign eoj_o = eoj_q;
  assign err_o = err_q;

  logic unused_chunk;
  assign unused_chunk = ^{chunk_i.group, info_count};

  // assertions
  // verilog_format: off
  aw_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_wr_req_o.aw_valid && !axi_wr_rsp_i.aw_ready |=>
      axi_wr_req_o.aw_valid && $stable(axi_wr_req_o.aw))
  else $error("AW dropped or changed before its handshake");

  w_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_wr_req_o.w_valid && !axi_wr_rsp_i.w_ready |=>
      axi_wr_req_o.w_valid && $stable(axi_wr_req_o.w))
  else $error("W dropped or changed before its handshake");

  aw_inside_page_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_wr_req_o.aw_valid |->
      axi_wr_req_o.aw.addr[BeatOffWidth-1:0] == '0
      && {1'b0, axi_wr_req_o.aw.addr[PageWidth-1:BeatOffWidth]}
         + (PageBeatWidth + 1)'(axi_wr_req_o.aw.len) < (PageBeatWidth + 1)'(PageBeats))
  else $error("AW burst crosses a 4 KB boundary");

  aw_length_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_wr_req_o.aw_valid |-> axi_wr_req_o.aw.len < 8'(MaxBeats))
  else $error("AW burst longer than a chunk");

  outstanding_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_q <= out_cnt_t'(MaxOutstanding))
  else $error("more than the configured bursts outstanding");

  b_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_done |-> out_q != '0)
  else $error("write response without an outstanding burst");

  b_has_info_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_q |-> info_out_valid)
  else $error("write response without burst information");

  aw_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_load |-> info_in_ready && aw_in_ready)
  else $error("AW issued without room");

  held_entry_w_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_held |-> !issue_handoff)
  else $error("W of a held completion entry handed on");

  for (genvar s = 0; s < Slots; s++) begin : g_slot_assert
    slot_chunks_no_underflow_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (chunk_sub_in[s] || chunk_sub_issue[s]) |->
        slot_chunks_q[s] + slot_chunk_t'(chunk_add[s])
          >= slot_chunk_t'(chunk_sub_in[s]) + slot_chunk_t'(chunk_sub_issue[s]))
    else $error("slot chunk counter underflow");

    slot_chunks_bounded_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_chunks_q[s] <= slot_chunk_t'(MaxSlotChunks))
    else $error("slot chunk counter overflow");

    slot_bursts_no_underflow_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) burst_sub[s] |-> slot_bursts_q[s] != '0)
    else $error("slot burst counter underflow");

    start_on_idle_slot_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_start_i.valid && job_start_i.slot == slot_t'(s) |-> idle_o[s])
    else $error("job started in a slot that still has writes");
  end

  chunk_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chunk_valid_i && !chunk_ready_o |=> chunk_valid_i && $stable(chunk_i))
  else $error("chunk dropped or changed before its handshake");

  chunk_size_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chunk_valid_i && !chunk_i.eoj |->
      chunk_i.nbytes != '0 && chunk_i.nbytes <= ChunkCountWidth'(ChunkBytes))
  else $error("chunk byte count out of range");

  cpl_req_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_req_valid_i && !cpl_req_ready_o |=> cpl_req_valid_i && $stable(cpl_req_i))
  else $error("completion request dropped or changed before its handshake");

  cpl_req_aligned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_req_valid_i |-> cpl_req_i.addr[CplOffWidth-1:0] == '0)
  else $error("unaligned completion entry");

  cpl_one_beat_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_valid_q && issue_cpl_q |-> issue_beats == beat_cnt_t'(1))
  else $error("completion entry spans more than one beat");

  issue_beats_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_valid_q |-> issue_beats != '0)
  else $error("chunk spans no beat");

  // a count as wide as MaxBeats needs no upper bound
  if (2 ** BeatCntWidth - 1 > MaxBeats) begin : g_beats_bounded
    issue_beats_bounded_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid_q |-> issue_beats <= beat_cnt_t'(MaxBeats))
    else $error("chunk spans too many beats");
  end
  // verilog_format: on

`ifndef SYNTHESIS
  // AWs taken by the skid buffer whose W burst has not left the pack. The chunk in the pack and
  // the chunk in the issue stage hold at most two bursts each.
  localparam int unsigned MaxAwAhead = 4;

  typedef logic [$clog2(MaxAwAhead+1)-1:0] aw_ahead_t;

  logic w_head_q;
  logic w_head_done;
  aw_ahead_t aw_ahead_q;

  assign w_head_done = pack_w_valid && pack_w_ready && w_head_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_head_q   <= 1'b1;
      aw_ahead_q <= '0;
    end else begin
      if (pack_w_valid && pack_w_ready) begin
        w_head_q <= pack_w.last;
      end
      aw_ahead_q <= aw_ahead_q + aw_ahead_t'(aw_load) - aw_ahead_t'(w_head_done);
    end
  end

  w_after_aw_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_head_done |-> aw_ahead_q != '0)
  else $error("W burst started before its AW was issued");

  aw_ahead_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_load && !w_head_done |-> aw_ahead_q < aw_ahead_t'(MaxAwAhead))
  else $error("more than %0d AWs ahead of their W bursts", MaxAwAhead);
`endif

endmodule
