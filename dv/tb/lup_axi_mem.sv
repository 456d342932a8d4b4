module lup_axi_mem
  import lup_pkg::*;
  import lup_tb_pkg::*;
#(
  parameter type axi_rd_req_t = lup_pkg::axi_rd_req_t,
  parameter type axi_rd_rsp_t = lup_pkg::axi_rd_rsp_t,
  parameter type axi_wr_req_t = lup_pkg::axi_wr_req_t,
  parameter type axi_wr_rsp_t = lup_pkg::axi_wr_rsp_t
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  input  axi_rd_req_t rd_req_i,
  output axi_rd_rsp_t rd_rsp_o,
  input  axi_wr_req_t wr_req_i,
  output axi_wr_rsp_t wr_rsp_o
);

  localparam int unsigned RdBytes = RdDataWidth / 8;
  localparam int unsigned WrBytes = WrDataWidth / 8;
  localparam int unsigned RdSize = $clog2(RdBytes);
  localparam int unsigned WrSize = $clog2(WrBytes);
  localparam int unsigned RdMaxLen = 15;
  // one LLR chunk of 128 bytes at any 32-byte offset: 5 beats of 32 bytes or 3 of 64
  localparam int unsigned ChunkBytes = 128;
  localparam int unsigned WrAlign = 32;
  localparam int unsigned WrMaxLen = (ChunkBytes + WrAlign - 1) / WrBytes;
  localparam longint unsigned PageSize = 4096;

  typedef struct {
    logic [IdWidth-1:0] id;
    longint unsigned    addr;
    int                 len;
    longint unsigned    due;
    logic [1:0]         resp;
    int                 error_beat;
  } burst_t;

  typedef struct {
    logic [IdWidth-1:0] id;
    logic [1:0]         resp;
    longint unsigned    due;
  } b_entry_t;

  lup_axi_mem_cfg cfg;

  longint unsigned cycle;

  // read state
  burst_t rd_queue[$];
  int rd_beat;
  logic ar_ready_q;
  logic r_valid_q;
  axi_r_t r_q;

  // write state
  burst_t aw_queue[$];
  axi_w_t w_queue[$];
  b_entry_t b_queue[$];
  int wr_beat;
  int wr_outstanding;
  longint unsigned wr_addrs[$];
  logic [7:0] wr_bytes[$];
  logic aw_ready_q;
  logic w_ready_q;
  logic b_valid_q;
  axi_b_t b_q;

  // previous cycle of each manager channel
  logic ar_pending_q;
  axi_ax_t ar_prev_q;
  logic aw_pending_q;
  axi_ax_t aw_prev_q;
  logic w_pending_q;
  axi_w_t w_prev_q;

  always_comb begin
    rd_rsp_o = '0;
    rd_rsp_o.ar_ready = ar_ready_q;
    rd_rsp_o.r_valid = r_valid_q;
    rd_rsp_o.r = r_q;
    wr_rsp_o = '0;
    wr_rsp_o.aw_ready = aw_ready_q;
    wr_rsp_o.w_ready = w_ready_q;
    wr_rsp_o.b_valid = b_valid_q;
    wr_rsp_o.b = b_q;
  end

  function automatic void fail(string text, string kind = "");
    if (cfg != null)
      cfg.report.error($sformatf("axi mem, cycle %0d: %s", cycle, text),
                       kind == "" ? "" : {"axi mem: ", kind});
    else $error("axi mem: %s", text);
  endfunction

  // last byte of a burst; a write may start above the bus alignment, in its first beat
  function automatic longint unsigned burst_end(axi_ax_t ax, int unsigned size);
    longint unsigned base = longint'(ax.addr) & ~((longint'(1) << size) - 1);
    return base + ((longint'(ax.len) + 1) << size) - 1;
  endfunction

  function automatic bit crosses_page(axi_ax_t ax, int unsigned size);
    return longint'(ax.addr) / PageSize != burst_end(ax, size) / PageSize;
  endfunction

  // rules every address phase must keep
  function automatic void check_ax(axi_ax_t ax, bit is_write);
    string kind = is_write ? "AW" : "AR";
    int unsigned size = is_write ? WrSize : RdSize;
    int unsigned max_len = is_write ? WrMaxLen : RdMaxLen;
    longint unsigned align = is_write ? longint'(WrAlign) : longint'(RdBytes);
    longint unsigned addr = longint'(ax.addr);
    if (ax.id != '0) fail($sformatf("%s id %0d is not 0", kind, ax.id), {kind, " id"});
    if (ax.size != 3'(size))
      fail($sformatf("%s size %0d, expected %0d", kind, ax.size, size), {kind, " size"});
    if (ax.burst != BurstIncr)
      fail($sformatf("%s burst type %0d is not INCR", kind, ax.burst), {kind, " burst"});
    if (int'(ax.len) > int'(max_len))
      fail($sformatf("%s len %0d above %0d", kind, ax.len, max_len), {kind, " len"});
    if (addr % align != 0)
      fail($sformatf("%s addr 0x%012x unaligned", kind, addr), {kind, " unaligned"});
    if (crosses_page(ax, size))
      fail($sformatf("%s addr 0x%012x len %0d crosses 4 KB", kind, addr, ax.len), {
           kind, " crosses 4 KB"});
    if (ax.lock != '0 || ax.cache != '0 || ax.prot != '0 || ax.qos != '0)
      fail($sformatf(
           "%s lock %0d cache %0d prot %0d qos %0d, expected zero",
           kind,
           ax.lock,
           ax.cache,
           ax.prot,
           ax.qos
           ), {kind, " lock-cache-prot-qos"});
  endfunction

  // Reads match the error ranges by the byte span of the burst. Writes match them by their
  // strobed bytes once the last beat is in, so only the burst count applies here.
  function automatic logic [1:0] burst_resp(bit is_write, longint unsigned addr, int len,
                                            output int error_beat);
    longint unsigned bytes = ((longint'(len) + 1) << RdSize) - addr % longint'(RdBytes);
    logic [1:0] resp;
    error_beat = -1;
    if (is_write) begin
      resp = cfg.write_error_countdown == 0 ? RespSlverr : RespOkay;
      if (cfg.write_error_countdown >= 0) cfg.write_error_countdown--;
    end else begin
      resp = cfg.range_resp(1'b0, addr, bytes, error_beat);
      if (cfg.read_error_countdown == 0) begin
        resp = RespSlverr;
        error_beat = -1;
      end
      if (cfg.read_error_countdown >= 0) cfg.read_error_countdown--;
    end
    return resp;
  endfunction

  // a burst as its address channel gives it, with its response drawn at acceptance
  function automatic burst_t take_ax(axi_ax_t ax, bit is_write, longint unsigned due);
    burst_t burst;
    check_ax(ax, is_write);
    burst.id   = ax.id;
    burst.addr = longint'(ax.addr);
    burst.len  = int'(ax.len);
    burst.due  = due;
    burst.resp = burst_resp(is_write, burst.addr, burst.len, burst.error_beat);
    return burst;
  endfunction

  function automatic void reset_state();
    rd_queue.delete();
    aw_queue.delete();
    w_queue.delete();
    b_queue.delete();
    rd_beat = 0;
    wr_beat = 0;
    wr_outstanding = 0;
    wr_addrs.delete();
    wr_bytes.delete();
  endfunction

  // Take one W beat into the burst at the head of the AW queue. Its strobed bytes are held
  // until the last beat, because an error range anywhere in the burst keeps every byte of it
  // out of the image. They are noted in the shadow map at the last beat too, so that a check
  // of the bytes written so far never takes in a burst whose bytes are not yet in the image,
  // and a burst cut by a reset writes nothing.
  function automatic void apply_w_beat(axi_w_t beat);
    burst_t burst = aw_queue[0];
    int unsigned offset = int'(burst.addr % longint'(WrBytes));
    longint unsigned addr = burst.addr - longint'(offset) + longint'(wr_beat * WrBytes);
    for (int i = 0; i < int'(WrBytes); i++) begin
      if (beat.strb[i] && wr_beat == 0 && i < int'(offset)) begin
        fail($sformatf("W strobe %0d below the start of the burst at 0x%012x", i, burst.addr),
             "W strobe below the burst start");
        continue;
      end
      if (beat.strb[i]) begin
        wr_addrs.push_back(addr + longint'(i));
        wr_bytes.push_back(beat.data[8*i+:8]);
      end
    end
    cfg.write_beats++;
    if (beat.last != (wr_beat == burst.len))
      fail($sformatf(
           "W last %0d on beat %0d of a %0d-beat burst at 0x%012x",
           beat.last,
           wr_beat,
           burst.len + 1,
           burst.addr
           ));
    if (beat.last || wr_beat == burst.len) begin
      b_entry_t entry;
      logic [1:0] strobed;
      foreach (wr_addrs[i]) cfg.shadow.note_write(wr_addrs[i]);
      strobed = cfg.strobed_resp(wr_addrs);
      if (!burst.resp[1]) burst.resp = strobed;
      if (!burst.resp[1]) foreach (wr_addrs[i]) cfg.mem.write8(wr_addrs[i], wr_bytes[i]);
      wr_addrs.delete();
      wr_bytes.delete();
      entry.id   = burst.id;
      entry.resp = burst.resp;
      entry.due  = cycle + longint'(cfg.write_latency);
      b_queue.push_back(entry);
      if (burst.resp[1]) cfg.write_errors_sent++;
      void'(aw_queue.pop_front());
      wr_beat = 0;
    end else begin
      wr_beat++;
    end
  endfunction

  int unsigned reset_edges = 0;

  // +read_exokay_every=N answers EXOKAY on every Nth R beat of an OKAY burst, the first beat
  // included, which is a descriptor beat
  int unsigned read_exokay_every = 0;
  longint unsigned read_beats_sent = 0;
  longint unsigned read_exokay_sent = 0;

  initial void'($value$plusargs("read_exokay_every=%d", read_exokay_every));

  final if (read_exokay_every != 0) $display("axi mem: %0d EXOKAY beats", read_exokay_sent);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_state();
      ar_ready_q <= 1'b0;
      r_valid_q <= 1'b0;
      r_q <= '0;
      aw_ready_q <= 1'b0;
      w_ready_q <= 1'b0;
      b_valid_q <= 1'b0;
      b_q <= '0;
      ar_pending_q <= 1'b0;
      aw_pending_q <= 1'b0;
      w_pending_q <= 1'b0;
      ar_prev_q <= '0;
      aw_prev_q <= '0;
      w_prev_q <= '0;

      // nothing may start while the block is in reset; the first clock edge
      // in reset is skipped, because flops that start from a random state
      // without a reset edge are cleared only by that edge
      if (clk_i && cfg != null && reset_edges > 0) begin
        if (rd_req_i.ar_valid !== 1'b0 || rd_req_i.r_ready !== 1'b0 ||
            wr_req_i.aw_valid !== 1'b0 || wr_req_i.w_valid !== 1'b0 || wr_req_i.b_ready !== 1'b0)
          fail($sformatf(
               "in reset: ARVALID %b RREADY %b AWVALID %b WVALID %b BREADY %b",
               rd_req_i.ar_valid,
               rd_req_i.r_ready,
               wr_req_i.aw_valid,
               wr_req_i.w_valid,
               wr_req_i.b_ready
               ), "valid-or-ready-in-reset");
      end
      if (clk_i) reset_edges++;
    end else if (cfg != null) begin
      logic   r_valid_next;
      logic   b_valid_next;
      axi_r_t r_next;
      axi_b_t b_next;
      reset_edges = 0;
      r_valid_next = r_valid_q;
      b_valid_next = b_valid_q;
      r_next = r_q;
      b_next = b_q;
      cycle++;

      // manager channels keep valid and payload until ready
      if (ar_pending_q && (!rd_req_i.ar_valid || rd_req_i.ar != ar_prev_q))
        fail("AR dropped or changed before ARREADY");
      if (aw_pending_q && (!wr_req_i.aw_valid || wr_req_i.aw != aw_prev_q))
        fail("AW dropped or changed before AWREADY");
      if (w_pending_q && (!wr_req_i.w_valid || wr_req_i.w != w_prev_q))
        fail("W dropped or changed before WREADY");
      ar_pending_q <= rd_req_i.ar_valid && !ar_ready_q;
      ar_prev_q <= rd_req_i.ar;
      aw_pending_q <= wr_req_i.aw_valid && !aw_ready_q;
      aw_prev_q <= wr_req_i.aw;
      w_pending_q <= wr_req_i.w_valid && !w_ready_q;
      w_prev_q <= wr_req_i.w;

      // R beat taken
      if (r_valid_q) begin
        if (!rd_req_i.r_ready) fail("RREADY low while R is valid");
        else begin
          cfg.read_beats++;
          if (r_q.last) begin
            void'(rd_queue.pop_front());
            rd_beat = 0;
          end else begin
            rd_beat++;
          end
          r_valid_next = 1'b0;
        end
      end

      // AR accepted
      if (rd_req_i.ar_valid && ar_ready_q) begin
        burst_t burst;
        burst = take_ax(rd_req_i.ar, 1'b0, cycle + longint'(cfg.read_latency));
        if (burst.resp[1]) cfg.read_errors_sent++;
        rd_queue.push_back(burst);
        cfg.read_bursts++;
        if (rd_queue.size() > int'(cfg.max_read_outstanding))
          fail($sformatf("%0d read bursts outstanding", rd_queue.size()));
        if (rd_queue.size() > int'(cfg.peak_read_outstanding))
          cfg.peak_read_outstanding = rd_queue.size();
      end

      // next R beat
      if (!r_valid_next && !cfg.stall_read_data && rd_queue.size() > 0 && rd_queue[0].due <= cycle &&
          !cfg.drop()) begin
        longint unsigned addr;
        addr = rd_queue[0].addr + longint'(rd_beat * RdBytes);
        r_next.id = rd_queue[0].id;
        r_next.resp = rd_queue[0].error_beat < 0 || rd_beat == rd_queue[0].error_beat ?
            rd_queue[0].resp : RespOkay;
        if (read_exokay_every != 0 && r_next.resp == RespOkay &&
            read_beats_sent % read_exokay_every == 0) begin
          r_next.resp = RespExokay;
          read_exokay_sent++;
        end
        read_beats_sent++;
        r_next.last = rd_beat == rd_queue[0].len;
        for (int i = 0; i < int'(RdBytes); i++)
        r_next.data[8*i+:8] = cfg.mem.read8(addr + longint'(i));
        r_valid_next = 1'b1;
      end

      // B response taken
      if (b_valid_q) begin
        if (!wr_req_i.b_ready) fail("BREADY low while B is valid");
        else begin
          wr_outstanding--;
          b_valid_next = 1'b0;
        end
      end

      // AW accepted
      if (wr_req_i.aw_valid && aw_ready_q) begin
        burst_t burst;
        burst = take_ax(wr_req_i.aw, 1'b1, 0);
        aw_queue.push_back(burst);
        cfg.write_bursts++;
        wr_outstanding++;
        if (wr_outstanding > int'(cfg.max_write_outstanding))
          fail($sformatf("%0d write bursts outstanding", wr_outstanding));
        if (wr_outstanding > int'(cfg.peak_write_outstanding))
          cfg.peak_write_outstanding = wr_outstanding;
      end

      // W beats, which may lead their AW
      if (wr_req_i.w_valid && w_ready_q) w_queue.push_back(wr_req_i.w);
      while (aw_queue.size() > 0 && w_queue.size() > 0) apply_w_beat(w_queue.pop_front());

      // next B response
      if (!b_valid_next && !cfg.stall_write_resp && b_queue.size() > 0 && b_queue[0].due <= cycle &&
          !cfg.drop()) begin
        b_entry_t entry;
        entry = b_queue.pop_front();
        b_next.id = entry.id;
        b_next.resp = entry.resp;
        b_valid_next = 1'b1;
      end

      r_valid_q <= r_valid_next;
      r_q <= r_next;
      b_valid_q <= b_valid_next;
      b_q <= b_next;
      ar_ready_q <= !cfg.stall_reads && !cfg.drop();
      aw_ready_q <= !cfg.stall_writes && !cfg.drop() && (!cfg.aw_waits_w || wr_req_i.w_valid);
      w_ready_q <= !cfg.stall_writes && !cfg.drop();
    end
  end

  // bursts still open, for the end-of-test check
  function automatic int open_bursts();
    return rd_queue.size() + wr_outstanding + w_queue.size();
  endfunction

  ar_page_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_req_i.ar_valid |-> !crosses_page(
      rd_req_i.ar, RdSize
  ))
  else $error("axi mem: AR at 0x%012x len %0d crosses 4 KB", rd_req_i.ar.addr, rd_req_i.ar.len);

  aw_page_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_req_i.aw_valid |-> !crosses_page(
      wr_req_i.aw, WrSize
  ))
  else $error("axi mem: AW at 0x%012x len %0d crosses 4 KB", wr_req_i.aw.addr, wr_req_i.aw.len);

endmodule
