  localparam int unsigned BeatBytes = RdDataWidth / 8;
  localparam int unsigned DescBeats = DescBytes / BeatBytes;
  localparam int unsigned VectorBytes = 256;
  localparam int unsigned MaxOutstanding = 16;
  localparam int unsigned MaxBurstBeats = 16;
  localparam longint unsigned WindowBits = 24;
  localparam longint unsigned DescWindow = 64'hF0 << WindowBits;
  localparam int unsigned KillDelay = 3;
  localparam int unsigned LateArLimit = 2;
  localparam int unsigned BusyDropLimit = 8;

  localparam int KindH = 0;
  localparam int KindY = 1;
  localparam int KindEoj = 2;
  localparam logic [1:0] RespExokay = 2'b01;

  typedef struct {
    int kind;
    int group;
    int set;
    int index;
    int beats;
    longint unsigned addr;
    longint unsigned prior_addr;
    int prior_beats;
  } exp_seg_t;

  typedef struct {
    longint unsigned addr;
    int beats;
    int beat;
    longint ready;
  } mem_burst_t;

  typedef struct {
    longint due;
    int words;
    int base;
  } free_t;

  // job fields common to both benches
  class job_base_c;
    int id;
    int slot;
    int users;
    int columns;
    bit stride15;
    int groups;
    int last_lanes;
    int nsym;
    bit [12:0] set_starts;
    int sets;
    longint unsigned set_pitch;
    longint unsigned h_base;
    longint unsigned y_base;
    longint unsigned y_pitch;
    bit soft_input;
    longint unsigned prior_base;
    int prior_bursts[longint unsigned];
    longint start_cycle;
    longint kill_cycle;
    longint eoj_cycle;
    longint last_seg_cycle;
    bit killed;
    bit aborted;
    bit has_err;
    bit eoj_seen;
    bit done;
    bit err_returned;
    int err_pulses;
    int late_ars;

    function bit owns(longint unsigned addr);
      return (addr >> WindowBits) == 64'(id + 1);
    endfunction
  endclass

  typedef class job_c;

  logic clk;
  logic rst_n;
  longint cycle;
  int errors;

  axi_rd_req_t axi_req;
  axi_rd_rsp_t axi_rsp;
  logic desc_req_valid;
  logic desc_req_ready;
  addr_t desc_req_addr;
  logic desc_req_header;
  logic desc_rsp_valid;
  logic [RdDataWidth-1:0] desc_rsp_data;
  logic desc_rsp_err;
  logic desc_rsp_last;
  `include "staging_signals.svh"
  logic [Slots-1:0] busy;
  logic [Slots-1:0] rd_err;
  logic act;

  lup_rd_dma #(
    .Cfg         (Cfg),
    .axi_rd_req_t(axi_rd_req_t),
    .axi_rd_rsp_t(axi_rd_rsp_t)
  ) dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .axi_rd_req_o     (axi_req),
    .axi_rd_rsp_i     (axi_rsp),
    .desc_req_valid_i (desc_req_valid),
    .desc_req_ready_o (desc_req_ready),
    .desc_req_addr_i  (desc_req_addr),
    .desc_req_header_i(desc_req_header),
    .desc_rsp_valid_o (desc_rsp_valid),
    .desc_rsp_data_o  (desc_rsp_data),
    .desc_rsp_err_o   (desc_rsp_err),
    .desc_rsp_last_o  (desc_rsp_last),
    .job_ctx_i        (job_ctx),
    .job_start_i      (job_start),
    .kill_i           (kill),
    .stg_wr_valid_o   (stg_wr_valid),
    .stg_wr_addr_o    (stg_wr_addr),
    .stg_wr_data_o    (stg_wr_data),
    .stg_wr_ring_o    (stg_wr_ring),
    .stg_free_valid_i (stg_free_valid),
    .stg_free_words_i (stg_free_words),
    .hstg_free_valid_i(hstg_free_valid),
    .hstg_free_words_i(hstg_free_words),
    .seg_valid_o      (seg_valid),
    .seg_ready_i      (seg_ready),
    .seg_o            (seg),
    .hseg_valid_o     (hseg_valid),
    .hseg_ready_i     (hseg_ready),
    .hseg_o           (hseg),
    .busy_o           (busy),
    .rd_err_o         (rd_err),
    .act_o            (act)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic void fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endfunction

  // words of the staging reservations that are due, released from their ring
  function automatic int release_due(ref free_t free_q[$], ref bit owned[]);
    int words = 0;
    for (int i = free_q.size() - 1; i >= 0; i--) begin
      if (free_q[i].due <= cycle) begin
        for (int b = 0; b < free_q[i].words; b++)
        owned[(free_q[i].base+b)%owned.size()] = 1'b0;
        words += free_q[i].words;
        free_q.delete(i);
      end
    end
    return words;
  endfunction

  // address-derived beat contents
  function automatic logic [RdDataWidth-1:0] pattern(longint unsigned addr);
    logic [RdDataWidth-1:0] p;
    for (int w = 0; w < RdDataWidth / 32; w++) begin
      p[32*w+:32] = 32'(addr >> 7) ^ (32'(w) << 26) ^ (32'(addr >> 31) * 32'h9e3779b9);
    end
    return p;
  endfunction

  // memory and consumer settings
  int latency;
  longint ar_stall_until;
  int ar_drop_every;
  int r_gap_every;
  int seg_ready_pct;
  int free_delay_min;
  int free_delay_max;
  bit err_addr[longint unsigned];
  bit exokay_addr[longint unsigned];
  int exokay_sent;

  job_c jobs[$];
  job_c in_slot[Slots];
  int next_slot;
  int next_id;
  longint kill_at[Slots];

  // figures of the run
  int crossing_segs;
  int partial_seen[2][17];
  longint r_beats;
  longint act_count;

  // AXI read memory
  mem_burst_t mem_q[$];
  int outstanding;
  logic ar_ready;
  logic ar_pending_q;
  logic r_valid;
  axi_r_t r_beat;
  logic r_taken_q;

  assign axi_rsp.ar_ready = ar_ready;
  assign axi_rsp.r_valid = r_valid;
  assign axi_rsp.r = r_beat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_ready <= 1'b0;
      ar_pending_q <= 1'b0;
      r_valid <= 1'b0;
      r_beat <= '0;
      mem_q.delete();
      outstanding = 0;
    end else begin
      // AR channel
      if (axi_req.ar_valid && !ar_pending_q) check_new_ar(64'(axi_req.ar.addr));
      if (axi_req.ar_valid && ar_ready) begin
        mem_burst_t b;
        if (axi_req.ar.id != '0) fail("ARID is not 0");
        if (axi_req.ar.size != 3'd7) fail("ARSIZE is not 128 bytes");
        if (axi_req.ar.burst != AxiBurstIncr) fail("ARBURST is not INCR");
        if (axi_req.ar.len >= 8'(MaxBurstBeats))
          fail($sformatf("ARLEN %0d too long", axi_req.ar.len));
        if (axi_req.ar.addr[6:0] != '0) fail("unaligned AR address");
        if ((axi_req.ar.addr >> 12) != ((axi_req.ar.addr + 48'(axi_req.ar.len) * 128) >> 12))
          fail($sformatf("burst at %h crosses 4 KB", axi_req.ar.addr));
        note_h_burst(64'(axi_req.ar.addr));
        note_prior_burst(64'(axi_req.ar.addr), int'(axi_req.ar.len) + 1);
        b.addr  = 64'(axi_req.ar.addr);
        b.beats = int'(axi_req.ar.len) + 1;
        b.beat  = 0;
        b.ready = cycle + longint'(latency);
        mem_q.push_back(b);
        outstanding++;
        if (outstanding > MaxOutstanding) fail($sformatf("%0d bursts outstanding", outstanding));
      end
      ar_pending_q <= axi_req.ar_valid && !ar_ready;
      ar_ready <= ((ar_drop_every == 0) || ((cycle + 1) % 64'(ar_drop_every) != 0))
          && cycle + 1 >= ar_stall_until;

      // R channel, in order, one beat per cycle
      r_valid <= 1'b0;
      if (mem_q.size() > 0 && cycle + 1 >= mem_q[0].ready && !(r_gap_every > 0 && $urandom_range(
              r_gap_every - 1
          ) == 0)) begin
        automatic longint unsigned a = mem_q[0].addr + longint'(mem_q[0].beat * BeatBytes);
        r_valid <= 1'b1;
        r_beat.id <= '0;
        r_beat.data <= pattern(a);
        r_beat.resp <= err_addr.exists(a) ? AxiRespSlverr
            : exokay_addr.exists(a) ? RespExokay : AxiRespOkay;
        if (exokay_addr.exists(a) && !err_addr.exists(a)) exokay_sent++;
        if (err_addr.exists(a)) foreach (jobs[i]) if (jobs[i].owns(a)) jobs[i].err_returned = 1'b1;
        r_beat.last <= mem_q[0].beat == mem_q[0].beats - 1;
        mem_q[0].beat++;
        if (mem_q[0].beat == mem_q[0].beats) begin
          void'(mem_q.pop_front());
          outstanding--;
        end
      end
      if (r_valid && !axi_req.r_ready) fail("R beat offered while RREADY is low");
    end
  end

  // a killed job may present only what was already queued for the AR channel
  function automatic void check_new_ar(longint unsigned addr);
    foreach (jobs[i]) begin
      if (jobs[i].owns(
              addr
          ) && jobs[i].killed && !jobs[i].done && cycle >= jobs[i].kill_cycle + 2) begin
        jobs[i].late_ars++;
        if (jobs[i].late_ars > LateArLimit)
          fail($sformatf("job %0d issues bursts after its kill", jobs[i].id));
      end
    end
  endfunction

  // descriptor requester
  longint unsigned desc_exp_addr[$];
  int desc_exp_beats[$];
  bit desc_exp_header[$];
  int desc_beat;
  int desc_done;
  int header_done;

  // a fetch asked for in the cycle in which the previous one ends would lose its request to the
  // same hazard as a job start (rd_dma_jobs.svh), so it fails instead
  task automatic desc_fetch(longint unsigned addr);
    if (desc_req_valid === 1'b1) fail("descriptor fetch asked for while one is presented");
    desc_req_valid <= 1'b1;
    desc_req_addr  <= addr_t'(addr);
    @(posedge clk);
    while (!desc_req_ready) @(posedge clk);
    desc_exp_addr.push_back(addr);
    desc_exp_beats.push_back(DescBeats);
    desc_exp_header.push_back(1'b0);
    desc_req_valid <= 1'b0;
  endtask

  // a prior header: one beat at a 128-byte aligned address, in every build
  task automatic header_fetch(longint unsigned addr);
    if (desc_req_valid === 1'b1) fail("header fetch asked for while a fetch is presented");
    desc_req_valid  <= 1'b1;
    desc_req_header <= 1'b1;
    desc_req_addr   <= addr_t'(addr);
    @(posedge clk);
    while (!desc_req_ready) @(posedge clk);
    desc_exp_addr.push_back(addr);
    desc_exp_beats.push_back(1);
    desc_exp_header.push_back(1'b1);
    desc_req_valid  <= 1'b0;
    desc_req_header <= 1'b0;
  endtask

  // The 8-user builds tie desc_rsp_last off, and it is checked only where the build has the
  // matrix port.
  always @(posedge clk) begin
    if (rst_n && desc_rsp_valid) begin
      if (desc_exp_addr.size() == 0) begin
        fail("descriptor response without a request");
      end else begin
        automatic longint unsigned a = desc_exp_addr[0] + longint'(desc_beat * BeatBytes);
        automatic bit header = desc_exp_header[0];
        automatic bit last = desc_beat == desc_exp_beats[0] - 1;
        if (desc_rsp_data !== pattern(a)) fail($sformatf("descriptor data of %h", a));
        if (desc_rsp_err !== err_addr.exists(a)) fail($sformatf("descriptor error flag of %h", a));
        if ((Cfg.matrix_port || header) && desc_rsp_last !== last)
          fail($sformatf("descriptor last flag of %h", a));
        if (last) begin
          desc_beat = 0;
          void'(desc_exp_addr.pop_front());
          void'(desc_exp_beats.pop_front());
          if (desc_exp_header.pop_front()) header_done++;
          else desc_done++;
        end else begin
          desc_beat++;
        end
      end
    end
  end

  function automatic bit seg_matches(seg_t s, exp_seg_t e, string tag);
    if (e.kind != int'(s.kind) || e.group != int'(s.group) || e.set != int'(s.set)
        || e.index != int'(s.index) || e.beats != int'(s.beats)) begin
      fail($sformatf(
           "%s set %0d beats %0d: expected kind %0d group %0d set %0d index %0d beats %0d",
           tag,
           s.set,
           s.beats,
           e.kind,
           e.group,
           e.set,
           e.index,
           e.beats
           ));
      return 1'b0;
    end
    return 1'b1;
  endfunction
