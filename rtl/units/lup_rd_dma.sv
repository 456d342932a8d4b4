module lup_rd_dma
  import lup_pkg::*;
#(
  parameter cfg_t Cfg = CfgFr2,
  parameter type axi_rd_req_t = lup_pkg::axi_rd_req_t,
  parameter type axi_rd_rsp_t = lup_pkg::axi_rd_rsp_t
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  output axi_rd_req_t                       axi_rd_req_o,
  input  axi_rd_rsp_t                       axi_rd_rsp_i,
  input  logic                              desc_req_valid_i,
  output logic                              desc_req_ready_o,
  input  addr_t                             desc_req_addr_i,
  input  logic                              desc_req_header_i,
  output logic                              desc_rsp_valid_o,
  output logic           [ RdDataWidth-1:0] desc_rsp_data_o,
  output logic                              desc_rsp_err_o,
  output logic                              desc_rsp_last_o,
  input  job_ctx_array_t                    job_ctx_i,
  input  job_start_t                        job_start_i,
  input  logic           [       Slots-1:0] kill_i,
  output logic                              stg_wr_valid_o,
  output logic           [StgAddrWidth-1:0] stg_wr_addr_o,
  output logic           [ RdDataWidth-1:0] stg_wr_data_o,
  output logic                              stg_wr_ring_o,
  input  logic                              stg_free_valid_i,
  input  logic           [  StgAddrWidth:0] stg_free_words_i,
  input  logic                              hstg_free_valid_i,
  input  logic           [ HStgAddrWidth:0] hstg_free_words_i,
  output logic                              seg_valid_o,
  input  logic                              seg_ready_i,
  output seg_t                              seg_o,
  output logic                              hseg_valid_o,
  input  logic                              hseg_ready_i,
  output seg_t                              hseg_o,
  output logic           [       Slots-1:0] busy_o,
  output logic           [       Slots-1:0] rd_err_o,
  output logic                              act_o
);

  localparam int unsigned Outstanding = int'(Cfg.rd_outstanding);
  localparam int unsigned BeatBytes = RdDataWidth / 8;
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned PageShift = $clog2(PageBytes);
  localparam int unsigned PageBeats = (1 << PageShift) / BeatBytes;
  localparam int unsigned MaxBurstBeats = 16;
  localparam int unsigned LenWidth = $clog2(MaxBurstBeats);
  localparam int unsigned BeatsWidth = SegBeatsWidth;
  localparam int unsigned SegCredits = 32;
  localparam int unsigned WalkDepth = 2;
  localparam int unsigned SeqWidth = StgAddrWidth + 2;
  localparam logic [2:0] ArSize = 3'(BeatShift);
  localparam int unsigned HSegCredits = 16;
  localparam int unsigned DescShift = $clog2(DescriptorBytes);

  // a data burst keeps its ring above its word address
  localparam int unsigned DestWidth = StgAddrWidth + 1;

  // segment as walked, with its staging reservation
  typedef struct packed {
    seg_kind_e               kind;
    slot_t                   slot;
    group_t                  group;
    set_t                    set;
    logic [SymWidth-1:0]     index;
    addr_t                   addr;
    logic [BeatsWidth-1:0]   beats;
    addr_t                   prior_addr;
    logic [BeatsWidth-1:0]   prior_beats;
    logic [StgAddrWidth-1:0] base;
  } walk_seg_t;

  // closed segment waiting for its last beat
  typedef struct packed {
    slot_t                   slot;
    group_t                  group;
    set_t                    set;
    logic [SymWidth-1:0]     index;
    logic [StgAddrWidth-1:0] base;
    logic [BeatsWidth-1:0]   beats;
    logic                    killed;
    logic [SeqWidth-1:0]     end_seq;
  } order_entry_t;

  typedef struct packed {
    seg_kind_e    kind;
    order_entry_t entry;
  } order_t;

  // one burst in flight, in AR order
  typedef struct packed {
    logic                 desc;
    slot_t                slot;
    logic [LenWidth-1:0]  len;
    logic [DestWidth-1:0] stg;
  } track_t;

  typedef struct packed {
    addr_t               addr;
    logic [LenWidth-1:0] len;
  } burst_t;

  logic [Slots-1:0] kill_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_q <= '0;
    end else begin
      kill_q <= kill_i;
    end
  end

  // Y segment walker
  logic walk_valid;
  logic walk_ready;
  walk_seg_t walk_seg;
  logic seg_done;
  logic [Slots-1:0] walk_busy;
  logic [Slots-1:0] h_busy;

  lup_rd_dma_walk #(
    .walk_seg_t(walk_seg_t),
    .SegCredits(SegCredits)
  ) u_walk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .job_ctx_i       (job_ctx_i),
    .job_start_i     (job_start_i),
    .kill_i          (kill_q),
    .stg_free_valid_i(stg_free_valid_i),
    .stg_free_words_i(stg_free_words_i),
    .seg_done_i      (seg_done),
    .seg_done_slot_i (seg_o.slot),
    .out_valid_o     (walk_valid),
    .out_ready_i     (walk_ready),
    .out_o           (walk_seg),
    .busy_o          (walk_busy)
  );

  assign busy_o = walk_busy | h_busy;

  logic split_in_valid;
  logic split_in_ready;
  walk_seg_t split_in;
  logic [$clog2(WalkDepth+1)-1:0] walk_count;

  lup_fifo #(
    .Depth (WalkDepth),
    .data_t(walk_seg_t)
  ) u_walk_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (walk_valid),
    .in_ready_o (walk_ready),
    .in_data_i  (walk_seg),
    .out_valid_o(split_in_valid),
    .out_ready_i(split_in_ready),
    .out_data_o (split_in),
    .count_o    (walk_count)
  );

  // burst splitter
  walk_seg_t split_seg;
  logic split_eoj;
  logic burst_valid;
  logic burst_ready;
  addr_t burst_addr;
  logic [LenWidth-1:0] burst_len;
  slot_t burst_slot;
  logic [StgAddrWidth-1:0] burst_stg;

  logic order_in_valid;
  logic order_in_ready;
  order_entry_t order_entry;
  order_t order_in;

  // an end-of-job marker reads nothing and closes as soon as it arrives
  assign split_eoj = split_seg.kind == SegEoj;

  lup_rd_dma_split #(
    .walk_seg_t(walk_seg_t),
    .order_t   (order_entry_t),
    .StgWidth  (StgAddrWidth),
    .SeqWidth  (SeqWidth),
    .LenWidth  (LenWidth)
  ) u_split (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .kill_i         (kill_q),
    .in_valid_i     (split_in_valid),
    .in_ready_o     (split_in_ready),
    .in_i           (split_in),
    .in_tail_addr_i (split_in.prior_addr),
    .in_tail_beats_i(split_in.prior_beats),
    .pass_i         (split_eoj),
    .seg_o          (split_seg),
    .burst_valid_o  (burst_valid),
    .burst_ready_i  (burst_ready),
    .burst_addr_o   (burst_addr),
    .burst_len_o    (burst_len),
    .burst_slot_o   (burst_slot),
    .burst_stg_o    (burst_stg),
    .order_valid_o  (order_in_valid),
    .order_o        (order_entry)
  );

  always_comb begin
    order_in.kind  = split_seg.kind;
    order_in.entry = order_entry;
  end

  // only the kind of the held segment is read here
  logic unused_split;
  assign unused_split = ^split_seg;

  // AR issue, descriptor reads first, then H bursts
  logic h_burst_valid;
  logic h_burst_ready;
  addr_t h_burst_addr;
  logic [LenWidth-1:0] h_burst_len;
  slot_t h_burst_slot;
  logic [HStgAddrWidth-1:0] h_burst_stg;
  logic [DestWidth-1:0] h_burst_dest;

  logic track_in_ready;
  logic track_out_valid;
  logic track_out_ready;
  track_t track_in;
  track_t track_head;
  logic [$clog2(Outstanding+1)-1:0] track_count;
  logic ar_in_ready;
  logic ar_push;
  burst_t ar_in;
  logic ar_valid;
  burst_t ar_burst;
  logic [LenWidth-1:0] desc_len;

  // a prior header is one beat in every build
  assign desc_len = desc_req_header_i ? '0 : LenWidth'(DescBeats - 1);

  assign desc_req_ready_o = track_in_ready && ar_in_ready;
  assign burst_ready = track_in_ready && ar_in_ready && !desc_req_valid_i && !h_burst_valid;
  assign h_burst_ready = track_in_ready && ar_in_ready && !desc_req_valid_i;
  assign ar_push = track_in_ready && ar_in_ready
      && (desc_req_valid_i || h_burst_valid || burst_valid);

  always_comb begin
    if (desc_req_valid_i) begin
      ar_in.addr = desc_req_addr_i;
      ar_in.len = desc_len;
      track_in.desc = 1'b1;
      track_in.slot = '0;
      track_in.len = desc_len;
      track_in.stg = '0;
    end else if (h_burst_valid) begin
      ar_in.addr = h_burst_addr;
      ar_in.len = h_burst_len;
      track_in.desc = 1'b0;
      track_in.slot = h_burst_slot;
      track_in.len = h_burst_len;
      track_in.stg = h_burst_dest;
    end else begin
      ar_in.addr = burst_addr;
      ar_in.len = burst_len;
      track_in.desc = 1'b0;
      track_in.slot = burst_slot;
      track_in.len = burst_len;
      track_in.stg = {1'b0, burst_stg};
    end
  end

  lup_skid #(
    .data_t(burst_t)
  ) u_ar_skid (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (ar_push),
    .in_ready_o (ar_in_ready),
    .in_data_i  (ar_in),
    .out_valid_o(ar_valid),
    .out_ready_i(axi_rd_rsp_i.ar_ready),
    .out_data_o (ar_burst)
  );

  lup_fifo #(
    .Depth (Outstanding),
    .data_t(track_t)
  ) u_tracker (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (ar_push),
    .in_ready_o (track_in_ready),
    .in_data_i  (track_in),
    .out_valid_o(track_out_valid),
    .out_ready_i(track_out_ready),
    .out_data_o (track_head),
    .count_o    (track_count)
  );

  logic r_ready_q;

  always_comb begin
    axi_rd_req_o = '0;
    axi_rd_req_o.ar.id = '0;
    axi_rd_req_o.ar.addr = ar_burst.addr;
    axi_rd_req_o.ar.len = 8'(ar_burst.len);
    axi_rd_req_o.ar.size = ArSize;
    axi_rd_req_o.ar.burst = AxiBurstIncr;
    axi_rd_req_o.ar.cache = '0;
    axi_rd_req_o.ar_valid = ar_valid;
    axi_rd_req_o.r_ready = r_ready_q;
  end

  // R beats, written to staging in arrival order
  logic r_accept;
  logic r_is_err;
  logic r_last_beat;
  logic [LenWidth-1:0] beat_q;
  logic [SeqWidth-1:0] rx_seq_q;
  logic [Slots-1:0] err_seen_q;
  logic [Slots-1:0][SeqWidth-1:0] err_pos_q;
  logic [Slots-1:0] rd_err_q;
  logic stg_wr_valid_q;
  logic [StgAddrWidth-1:0] stg_wr_addr_q;
  logic desc_rsp_valid_q;
  logic desc_rsp_err_q;
  logic desc_rsp_last_q;
  logic head_ring;
  logic [StgAddrWidth-1:0] head_stg;
  logic stg_wr_ring_q;
  logic h_beat;
  logic err_mark;
  logic [RdDataWidth-1:0] r_data_q;
  logic act_q;

  assign r_accept = axi_rd_rsp_i.r_valid && r_ready_q;
  assign r_is_err = axi_rd_rsp_i.r.resp[AxiRespErrorBit];
  assign r_last_beat = beat_q == track_head.len;
  assign track_out_ready = r_accept && r_last_beat;
  assign err_mark = r_accept && !track_head.desc && r_is_err && !err_seen_q[track_head.slot];

  // the H ring is smaller, so its word addresses wrap at its own size
  logic [HStgAddrWidth-1:0] h_word;
  logic [ StgAddrWidth-1:0] y_word;

  assign h_word = track_head.stg[HStgAddrWidth-1:0] + HStgAddrWidth'(beat_q);
  assign y_word = track_head.stg[StgAddrWidth-1:0] + StgAddrWidth'(beat_q);
  assign head_ring = track_head.stg[DestWidth-1];
  assign head_stg = head_ring ? StgAddrWidth'(h_word) : y_word;

  assign h_beat = r_accept && !track_head.desc && head_ring;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_ready_q <= 1'b0;
      beat_q <= '0;
      rx_seq_q <= '0;
      err_seen_q <= '0;
      rd_err_q <= '0;
      stg_wr_valid_q <= 1'b0;
      desc_rsp_valid_q <= 1'b0;
      desc_rsp_err_q <= 1'b0;
      desc_rsp_last_q <= 1'b0;
      stg_wr_ring_q <= 1'b0;
      act_q <= 1'b0;
    end else begin
      r_ready_q <= 1'b1;
      stg_wr_valid_q <= r_accept && !track_head.desc;
      desc_rsp_valid_q <= r_accept && track_head.desc;
      act_q <= r_accept;
      rd_err_q <= '0;
      if (r_accept) begin
        beat_q <= r_last_beat ? '0 : beat_q + LenWidth'(1);
        desc_rsp_err_q <= r_is_err;
        desc_rsp_last_q <= r_last_beat;
        stg_wr_ring_q <= head_ring;
        if (!track_head.desc && !head_ring) rx_seq_q <= rx_seq_q + SeqWidth'(1);
      end

      for (int s = 0; s < Slots; s++) begin
        if (job_start_i.valid && job_start_i.slot == slot_t'(s)) begin
          err_seen_q[s] <= 1'b0;
        end else if (r_accept && !track_head.desc && r_is_err
                     && track_head.slot == slot_t'(s) && !err_seen_q[s]) begin
          err_seen_q[s] <= 1'b1;
          rd_err_q[s]   <= 1'b1;
        end
      end
    end
  end

  // beat data and positions, qualified by the valids above
  always_ff @(posedge clk_i) begin
    if (r_accept) begin
      r_data_q <= axi_rd_rsp_i.r.data;
      stg_wr_addr_q <= head_stg;
    end
    for (int s = 0; s < Slots; s++) begin
      if (r_accept && !track_head.desc && r_is_err
          && track_head.slot == slot_t'(s) && !err_seen_q[s]) begin
        err_pos_q[s] <= rx_seq_q + SeqWidth'(1);
      end
    end
  end

  assign stg_wr_valid_o = stg_wr_valid_q;
  assign stg_wr_addr_o = stg_wr_addr_q;
  assign stg_wr_data_o = r_data_q;
  assign desc_rsp_valid_o = desc_rsp_valid_q;
  assign desc_rsp_data_o = r_data_q;
  assign desc_rsp_err_o = desc_rsp_err_q;
  assign desc_rsp_last_o = (DescBeats == 1) || desc_rsp_last_q;
  assign stg_wr_ring_o = stg_wr_ring_q;
  assign rd_err_o = rd_err_q;
  assign act_o = act_q;

  // segments close in stream order and retire once their last beat is written
  logic order_out_valid;
  logic order_out_ready;
  order_t order_head;
  logic [$clog2(SegCredits+1)-1:0] order_count;
  logic [SeqWidth-1:0] order_wait;
  logic [SeqWidth-1:0] order_err_dist;
  logic order_done;
  logic out_in_ready;
  seg_t retire;

  lup_fifo #(
    .Depth (SegCredits),
    .data_t(order_t)
  ) u_order (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (order_in_valid),
    .in_ready_o (order_in_ready),
    .in_data_i  (order_in),
    .out_valid_o(order_out_valid),
    .out_ready_i(order_out_ready),
    .out_data_o (order_head),
    .count_o    (order_count)
  );

  // sequence distances are taken modulo 2**SeqWidth, far above the beats in flight
  assign order_wait = rx_seq_q - order_head.entry.end_seq;
  assign order_err_dist = order_head.entry.end_seq - err_pos_q[order_head.entry.slot];
  assign order_done = order_out_valid && !order_wait[SeqWidth-1];
  assign order_out_ready = order_done && out_in_ready;

  always_comb begin
    retire.kind = order_head.kind;
    retire.slot = order_head.entry.slot;
    retire.group = order_head.entry.group;
    retire.set = order_head.entry.set;
    retire.index = order_head.entry.index;
    retire.base = order_head.entry.base;
    retire.beats = order_head.entry.beats;
    retire.err = order_head.kind != SegEoj && (order_head.entry.killed
        || (err_seen_q[order_head.entry.slot] && !order_err_dist[SeqWidth-1]));
  end

  lup_skid #(
    .data_t(seg_t)
  ) u_seg_skid (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (order_done),
    .in_ready_o (out_in_ready),
    .in_data_i  (retire),
    .out_valid_o(seg_valid_o),
    .out_ready_i(seg_ready_i),
    .out_data_o (seg_o)
  );

  assign seg_done = seg_valid_o && seg_ready_i;

  // H segment stream, one basepoint a segment with the matrix port and one
  // H frame of up to two basepoints without it
  lup_rd_dma_hstream #(
    .SegCredits      (HSegCredits),
    .LenWidth        (LenWidth),
    .PairedBasepoints(!Cfg.matrix_port)
  ) u_hstream (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .job_ctx_i        (job_ctx_i),
    .job_start_i      (job_start_i),
    .kill_i           (kill_q),
    .hstg_free_valid_i(hstg_free_valid_i),
    .hstg_free_words_i(hstg_free_words_i),
    .burst_valid_o    (h_burst_valid),
    .burst_ready_i    (h_burst_ready),
    .burst_addr_o     (h_burst_addr),
    .burst_len_o      (h_burst_len),
    .burst_slot_o     (h_burst_slot),
    .burst_stg_o      (h_burst_stg),
    .beat_i           (h_beat),
    .err_mark_i       (err_mark),
    .err_slot_i       (track_head.slot),
    .err_seen_i       (err_seen_q),
    .seg_valid_o      (hseg_valid_o),
    .seg_ready_i      (hseg_ready_i),
    .seg_o            (hseg_o),
    .busy_o           (h_busy)
  );

  assign h_burst_dest = {1'b1, StgAddrWidth'(h_burst_stg)};

  // assertions
`ifndef SYNTHESIS
  ar_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_rd_req_o.ar_valid && !axi_rd_rsp_i.ar_ready
      |=> axi_rd_req_o.ar_valid && $stable(
      axi_rd_req_o.ar
  ))
  else $error("AR changed before its handshake");

  ar_inside_page_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_rd_req_o.ar_valid
      |-> 32'(axi_rd_req_o.ar.addr[PageShift-1:BeatShift]) + 32'(axi_rd_req_o.ar.len) < PageBeats
          && axi_rd_req_o.ar.addr[BeatShift-1:0] == '0
          && axi_rd_req_o.ar.len < 8'(MaxBurstBeats))
  else $error("burst crosses a 4 KB boundary or is malformed");

  tracker_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(track_count) <= Outstanding)
  else $error("more bursts outstanding than allowed");

  tracker_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_push |-> track_in_ready && ar_in_ready)
  else $error("tracker overflow");

  queue_counts_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(walk_count) <= WalkDepth && 32'(order_count) <= SegCredits)
  else $error("walk or order queue count out of range");

  order_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_in_valid |-> order_in_ready)
  else $error("segment order queue overflow");

  r_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_rd_rsp_i.r_valid |-> track_out_valid)
  else $error("R beat without a burst outstanding");

  r_matches_burst_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_accept |-> axi_rd_rsp_i.r.last == r_last_beat
                   && axi_rd_rsp_i.r.id == '0)
  else $error("R last or id does not match the burst");

  r_ready_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_ready_q |=> r_ready_q)
  else $error("RREADY dropped");

  seg_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seg_valid_o && !seg_ready_i |=> seg_valid_o && $stable(
      seg_o
  ))
  else $error("segment changed before its handshake");

  desc_req_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_req_valid_i && !desc_req_ready_o |=> desc_req_valid_i && $stable(
      {desc_req_addr_i, desc_req_header_i}
  ))
  else $error("descriptor request changed before its handshake");

  desc_req_aligned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_req_valid_i |-> desc_req_header_i ? desc_req_addr_i[BeatShift-1:0] == '0
                                             : desc_req_addr_i[DescShift-1:0] == '0)
  else $error("unaligned descriptor or header address");

  // segments leave in ring order
  logic seg_seen_q;
  logic [StgAddrWidth-1:0] seg_next_base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_seen_q <= 1'b0;
      seg_next_base_q <= '0;
    end else if (seg_done) begin
      seg_seen_q <= 1'b1;
      seg_next_base_q <= seg_o.base + StgAddrWidth'(seg_o.beats);
    end
  end

  seg_ring_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seg_valid_o && seg_seen_q |-> seg_o.base == seg_next_base_q)
  else $error("segment out of stream order");

  // Y segments of a slot leave in group and symbol order
  logic [Slots-1:0] y_seen_q;
  group_t [Slots-1:0] y_group_q;
  logic [Slots-1:0][SymWidth-1:0] y_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      y_seen_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (job_start_i.valid && job_start_i.slot == slot_t'(s)) begin
          y_seen_q[s] <= 1'b0;
        end else if (seg_done && seg_o.kind == SegY && seg_o.slot == slot_t'(s)) begin
          y_seen_q[s]  <= 1'b1;
          y_group_q[s] <= seg_o.group;
          y_index_q[s] <= seg_o.index;
        end
      end
    end
  end

  y_group_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seg_valid_o && seg_o.kind == SegY
      |-> y_seen_q[seg_o.slot]
          ? (seg_o.group == y_group_q[seg_o.slot]
             && seg_o.index == y_index_q[seg_o.slot] + SymWidth'(1))
            || (seg_o.group == y_group_q[seg_o.slot] + GroupWidth'(1) && seg_o.index == '0)
          : seg_o.group == '0 && seg_o.index == '0)
  else $error("Y segment out of group order");

  stg_ring_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stg_wr_valid_o && stg_wr_ring_o |-> 32'(stg_wr_addr_o) < HStagingWords)
  else $error("staging write beyond the H ring");
`endif

endmodule
