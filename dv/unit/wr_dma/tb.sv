module tb;
  import lup_pkg::*;

  localparam cfg_t Cfg = Users > 8 ? CfgL16 : CfgFr2;
  localparam int unsigned BeatBytes = WrDataWidth / 8;
  localparam int unsigned MaxOutstanding = int'(Cfg.wr_outstanding);
  localparam int unsigned CplJob = 32'h4000_0000;
  localparam longint unsigned CplRegion = 64'h0000_7000_0000_0000;
  localparam int unsigned ThroughputWarmup = 32;
  // one chunk of each user in every 64-cycle frame
  localparam real MinChunksPer64 = Users;
  localparam longint unsigned TimeoutCycles = 400000;

  // one job as the bench sees it
  class tb_job;
    int              index;
    int              slot;
    int              users;
    int              columns;
    int              nsc;
    int              nsym;
    int              groups;
    int              qm               [Users];
    longint unsigned base             [Users];
    longint unsigned cpl_addr;
    bit              kill;
    int              kill_after;
    int              extra_after_kill;
    longint unsigned kill_cycle;
    bit              err_expected;
    bit              cpl_err_expected;
    int              first_chunk;
    int              num_chunks;
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  axi_wr_req_t axi_req;
  axi_wr_rsp_t axi_rsp;
  job_ctx_array_t job_ctx;
  job_start_t job_start;
  logic [Slots-1:0] kill;
  logic chunk_valid;
  logic chunk_ready;
  chunk_t chunk;
  logic cpl_req_valid;
  logic cpl_req_ready;
  cpl_req_t cpl_req;
  logic cpl_rsp_valid;
  logic cpl_rsp_err;
  logic [Slots-1:0] eoj;
  logic [Slots-1:0] idle;
  logic [Slots-1:0] err;
  logic act;
  logic cpl_hold;

  lup_wr_dma #(
      .Cfg         (Cfg),
      .axi_wr_req_t(axi_wr_req_t),
      .axi_wr_rsp_t(axi_wr_rsp_t)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .axi_wr_req_o   (axi_req),
      .axi_wr_rsp_i   (axi_rsp),
      .job_ctx_i      (job_ctx),
      .job_start_i    (job_start),
      .kill_i         (kill),
      .chunk_valid_i  (chunk_valid),
      .chunk_ready_o  (chunk_ready),
      .chunk_i        (chunk),
      .cpl_req_valid_i(cpl_req_valid),
      .cpl_req_ready_o(cpl_req_ready),
      .cpl_req_i      (cpl_req),
      .cpl_rsp_valid_o(cpl_rsp_valid),
      .cpl_rsp_err_o  (cpl_rsp_err),
      .cpl_hold_i     (cpl_hold),
      .eoj_o          (eoj),
      .idle_o         (idle),
      .err_o          (err),
      .act_o          (act)
  );

  always #1 clk = ~clk;

  longint unsigned cycle = 0;
  int unsigned errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Bench processes run just after a rising edge and sample the design at the falling edge
  // before the next one, so they never race the design's own updates.
  task automatic step();
    @(negedge clk);
    @(posedge clk);
  endtask

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  // knobs of the current phase
  int unsigned                 aw_drop_n = 0;
  int unsigned                 w_drop_n = 0;
  int unsigned                 b_drop_n = 0;
  int unsigned                 b_lat_min = 200;
  int unsigned                 b_lat_max = 200;
  int unsigned                 gap_percent = 0;
  int unsigned                 interference_percent = 0;
  bit                          aw_stall;
  bit                          aw_waits_w;

  // expected bytes and what was written
  int                          exp_owner                            [longint unsigned];
  int                          exp_chunk                            [longint unsigned];
  byte unsigned                exp_value                            [longint unsigned];
  bit                          written                              [longint unsigned];
  bit                          err_beat                             [longint unsigned];

  tb_job                       jobs                                 [$];
  longint unsigned             chunk_addr                           [$];
  int                          chunk_nbytes                         [$];
  int                          chunk_qm                             [$];
  int                          chunk_written                        [$];
  longint unsigned             chunk_accept                         [$];
  bit                          job_done                             [int];
  int                          open_bursts                          [int];

  longint unsigned             alloc_next = 64'h0000_0100_0000_0000;
  int unsigned                 cpl_count = 0;
  int unsigned                 slot_next = 0;
  bit              [Slots-1:0] slot_busy = '0;
  int                          started_q                            [$];
  int                          active_q                             [$];

  // coverage
  int unsigned                 cov_offset                           [4]                [BeatBytes];
  int unsigned                 cov_lanes                            [4];
  int unsigned                 cov_split = 0;
  int unsigned                 cov_killed_dropped = 0;
  int unsigned                 cov_killed_written = 0;
  int unsigned                 cov_err_jobs = 0;
  int unsigned                 cov_cpl_err = 0;
  int unsigned                 cov_both_slots_busy = 0;
  int unsigned                 cov_interference = 0;
  int unsigned                 cov_w_ahead = 0;
  int unsigned                 b_count = 0;
  int unsigned                 act_count = 0;
  int unsigned                 out_now = 0;
  int unsigned                 out_peak = 0;

  function automatic int qm_index(int qm);
    return qm / 2 - 1;
  endfunction

  // AXI write memory model, which takes W beats ahead of their AW and writes them once it has it
  longint unsigned aw_addr_q        [$];
  int              aw_len_q         [$];
  axi_w_t          w_data_q         [$];
  longint unsigned w_taken_q        [$];
  int              w_beat = 0;
  int              burst_job = -1;
  bit              burst_err = 1'b0;
  longint unsigned b_due_q          [$];
  bit              b_err_q          [$];
  int              b_job_q          [$];

  // owner and chunk of every burst in AW order, taken from the first strobed byte
  bit              burst_log;
  int              burst_owner      [$];
  int              burst_chunk      [$];

  // completion entry under a hold that started before its AW, and the cycles of that hold
  int              held_owner = -1;
  longint unsigned held_from = 0;
  longint unsigned held_until = 0;

  function automatic void log_burst(longint unsigned beat_addr, logic [BeatBytes-1:0] strb);
    longint unsigned addr;
    for (int j = 0; j < BeatBytes; j++) begin
      if (!strb[j]) continue;
      addr = beat_addr + longint'(j);
      burst_owner.push_back(exp_owner.exists(addr) ? exp_owner[addr] : -1);
      burst_chunk.push_back(exp_chunk.exists(addr) ? exp_chunk[addr] : -1);
      return;
    end
  endfunction

  function automatic bit drop(int unsigned n);
    return n != 0 && $urandom_range(n - 1) == 0;
  endfunction

  task automatic model_beat(axi_w_t beat, longint unsigned taken);
    longint unsigned beat_addr;
    longint unsigned addr;
    int owner;
    bit held_reported = 1'b0;
    beat_addr = aw_addr_q[0] + longint'(w_beat) * BeatBytes;
    if (w_beat == 0 && burst_log) log_burst(beat_addr, beat.strb);
    for (int j = 0; j < BeatBytes; j++) begin
      if (!beat.strb[j]) continue;
      addr = beat_addr + longint'(j);
      if (err_beat.exists(addr >> 5)) burst_err = 1'b1;
      if (!exp_owner.exists(addr)) begin
        fail($sformatf("byte %h written outside the expected buffers", addr));
        continue;
      end
      owner = exp_owner[addr];
      if (owner == held_owner && taken >= held_from && taken <= held_until && !held_reported) begin
        fail($sformatf("entry at %h: W beat taken in cycle %0d while the entry was held",
                       aw_addr_q[0], taken));
        held_reported = 1'b1;
      end
      if (owner >= CplJob && (aw_len_q[0] != 0 || $countones(beat.strb) != CplBytes)) begin
        fail($sformatf("completion entry at %h not written as one beat of %0d strobes",
                       aw_addr_q[0], CplBytes));
      end
      if (burst_job < 0) burst_job = owner;
      else if (burst_job != owner) fail($sformatf("burst at %h writes two jobs", aw_addr_q[0]));
      if (written.exists(addr)) begin
        fail($sformatf("byte %h written twice", addr));
        continue;
      end
      if (job_done.exists(owner)) fail($sformatf("byte %h written after its job finished", addr));
      if (beat.data[8*j+:8] != exp_value[addr]) begin
        fail($sformatf("byte %h: %h, expected %h", addr, beat.data[8*j+:8], exp_value[addr]));
      end
      written[addr] = 1'b1;
      if (exp_chunk[addr] >= 0) chunk_written[exp_chunk[addr]]++;
    end
    if (beat.last != (w_beat == aw_len_q[0])) fail("WLAST does not match AWLEN");
    if (w_beat == aw_len_q[0]) begin
      if (burst_job < 0) fail("burst without strobes");
      b_due_q.push_back(cycle + 64'($urandom_range(b_lat_max, b_lat_min)));
      b_err_q.push_back(burst_err);
      b_job_q.push_back(burst_job);
      if (open_bursts.exists(burst_job)) open_bursts[burst_job]++;
      else open_bursts[burst_job] = 1;
      void'(aw_addr_q.pop_front());
      void'(aw_len_q.pop_front());
      w_beat = 0;
      burst_job = -1;
      burst_err = 1'b0;
    end else begin
      w_beat++;
    end
  endtask

  bit out_of_reset;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset = 1'b0;
      axi_rsp <= '0;
      aw_addr_q.delete();
      aw_len_q.delete();
      w_data_q.delete();
      w_taken_q.delete();
      b_due_q.delete();
      b_err_q.delete();
      b_job_q.delete();
      w_beat = 0;
    end else begin
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        if (axi_req.aw.size != 3'($clog2(BeatBytes)) || axi_req.aw.burst != AxiBurstIncr
            || axi_req.aw.id != '0) begin
          fail("AW size, burst type or id");
        end
        if ((64'(axi_req.aw.addr) & 64'hfff) + (64'(axi_req.aw.len) + 1) * BeatBytes > 4096) begin
          fail($sformatf("AW at %h, len %0d crosses 4 KB", axi_req.aw.addr, axi_req.aw.len));
        end
        aw_addr_q.push_back(64'(axi_req.aw.addr));
        aw_len_q.push_back(int'(axi_req.aw.len));
        out_now++;
        if (out_now > out_peak) out_peak = out_now;
        if (out_now > MaxOutstanding) begin
          fail($sformatf("more than %0d bursts outstanding", MaxOutstanding));
        end
      end
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        if (aw_addr_q.size() == 0) cov_w_ahead++;
        w_data_q.push_back(axi_req.w);
        w_taken_q.push_back(cycle);
      end
      while (aw_addr_q.size() != 0 && w_data_q.size() != 0) begin
        model_beat(w_data_q.pop_front(), w_taken_q.pop_front());
      end
      if (axi_rsp.b_valid && axi_req.b_ready) begin
        b_count++;
        out_now--;
        open_bursts[b_job_q[0]]--;
        void'(b_due_q.pop_front());
        void'(b_err_q.pop_front());
        void'(b_job_q.pop_front());
      end
      // BREADY rises in the first cycle after the block leaves reset
      if (out_of_reset && !axi_req.b_ready) fail("BREADY low after reset");
      out_of_reset = 1'b1;

      // A subordinate may hold AWREADY until it sees WVALID, and WREADY until it has the AW
      // (AXI4, dependencies between channel handshake signals).
      if (aw_waits_w) begin
        axi_rsp.aw_ready <= axi_req.aw_valid && axi_req.w_valid && !axi_rsp.aw_ready;
        axi_rsp.w_ready  <= aw_addr_q.size() != 0 && !drop(w_drop_n);
      end else begin
        axi_rsp.aw_ready <= !drop(aw_drop_n) && !aw_stall;
        axi_rsp.w_ready  <= !drop(w_drop_n);
      end
      if (b_due_q.size() != 0 && b_due_q[0] <= cycle + 1 && !drop(b_drop_n)) begin
        axi_rsp.b_valid <= 1'b1;
        axi_rsp.b.resp  <= b_err_q[0] ? AxiRespSlverr : AxiRespOkay;
        axi_rsp.b.id    <= '0;
      end else begin
        axi_rsp.b_valid <= 1'b0;
      end
    end
  end

  // an AW once raised stays unchanged until AWREADY
  logic aw_pending;
  axi_ax_t aw_pending_value;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_pending <= 1'b0;
    end else begin
      if (aw_pending && (!axi_req.aw_valid || axi_req.aw != aw_pending_value))
        fail("AW withdrawn or changed before AWREADY");
      aw_pending <= axi_req.aw_valid && !axi_rsp.aw_ready;
      aw_pending_value <= axi_req.aw;
    end
  end

  // write channels that stop moving while an AW waits
  int unsigned aw_wait_cycles = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (!axi_req.aw_valid || (axi_req.aw_valid && axi_rsp.aw_ready)
          || (axi_req.w_valid && axi_rsp.w_ready)) begin
        aw_wait_cycles <= 0;
      end else begin
        aw_wait_cycles <= aw_wait_cycles + 1;
      end
      if (aw_wait_cycles == 2000) begin
        $fatal(1, "cycle %0d: AW at %h waited 2000 cycles with WVALID %0b and no transfer", cycle,
               axi_req.aw.addr, axi_req.w_valid);
      end
    end
  end

  // act_o and idle_o monitors
  logic  prev_take = 1'b0;
  slot_t prev_slot = '0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (act) act_count++;
      if (prev_take && idle[prev_slot]) fail("idle high with a chunk of the slot in process");
      prev_take <= chunk_valid && chunk_ready && !chunk.eoj;
      prev_slot <= chunk.slot;
      if (slot_busy == '1) cov_both_slots_busy++;
    end
  end

  // buffers of a job, 4 KB crossings and error beats placed on request
  function automatic longint unsigned place(int nbytes, int offset, bit near_page);
    longint unsigned addr;
    alloc_next += 64'(BeatBytes) * 64'(1 + $urandom_range(3));
    if (near_page) begin
      alloc_next = (alloc_next + 4095) & ~64'hfff;
      alloc_next += 4096 - 64'($urandom_range(400, 40));
    end
    addr = (alloc_next & ~64'(BeatBytes - 1)) + 64'(offset);
    alloc_next = addr + 64'(nbytes);
    return addr;
  endfunction

  function automatic tb_job make_job(int index, int pair_base, bit near_page, bit with_err);
    tb_job job = new();
    int pair;
    int lanes_choice;
    job.index = index;
    job.users = pair_base >= 0 ? Users : 1 + $urandom_range(Users - 1);
    lanes_choice = pair_base >= 0 ? index % 4 : $urandom_range(3);
    case (lanes_choice)
      0: job.nsc = 36 + 48 * $urandom_range(1);
      1: job.nsc = 24 + 48 * $urandom_range(1);
      2: job.nsc = 12 + 48 * $urandom_range(1);
      default: job.nsc = 48 * (1 + $urandom_range(1));
    endcase
    job.nsym   = 1 + $urandom_range(2);
    job.groups = (job.nsc + Lanes - 1) / Lanes;
    for (int u = 0; u < Users; u++) begin
      job.qm[u]   = 0;
      job.base[u] = 0;
    end
    for (int u = 0; u < job.users; u++) begin
      int offset;
      if (pair_base >= 0) begin
        pair = (pair_base + u) % (4 * BeatBytes);
        job.qm[u] = 2 * (pair / BeatBytes + 1);
        offset = pair % BeatBytes;
      end else begin
        job.qm[u] = 2 * (1 + $urandom_range(3));
        offset = $urandom_range(BeatBytes - 1);
      end
      job.base[u] = place(job.nsym * job.nsc * job.qm[u], offset, near_page);
      if (with_err && $urandom_range(1) == 0) begin
        err_beat[(job.base[u]+64'($urandom_range(job.nsym*job.nsc*job.qm[u]-1)))>>5] = 1'b1;
      end
    end
    // Interference columns get a modulation order and a buffer that no chunk may reach, so
    // a write for one of them lands outside the expected buffers. A job of the build's full user
    // count has no room for them.
    job.columns = job.users;
    if (interference_percent != 0 && job.users < Users) begin
      if ($urandom_range(99) < interference_percent) begin
        job.columns = job.users + 1 + $urandom_range(Users - job.users - 1);
        for (int u = job.users; u < job.columns; u++) begin
          job.qm[u]   = 8;
          job.base[u] = place(job.nsym * job.nsc * 8, $urandom_range(BeatBytes - 1), near_page);
        end
        cov_interference++;
      end
    end
    job.cpl_addr = CplRegion + 64'(CplBytes * cpl_count);
    cpl_count++;
    if (with_err && $urandom_range(2) == 0) err_beat[job.cpl_addr>>5] = 1'b1;
    job.cpl_err_expected = err_beat.exists(job.cpl_addr >> 5);
    job.kill = 1'b0;
    job.kill_after = 0;
    job.extra_after_kill = 0;
    job.kill_cycle = 0;
    job.err_expected = 1'b0;
    return job;
  endfunction

  // expected bytes of every chunk, by the address rule
  task automatic build_chunks(tb_job job);
    job.first_chunk = chunk_addr.size();
    for (int g = 0; g < job.groups; g++) begin
      for (int s = 0; s < job.nsym; s++) begin
        for (int u = 0; u < job.users; u++) begin
          int lanes = (g == job.groups - 1) ? job.nsc - Lanes * g : Lanes;
          int nbytes = lanes * job.qm[u];
          longint unsigned addr = job.base[u] + 64'((s * job.nsc + Lanes * g) * job.qm[u]);
          int id = chunk_addr.size();
          chunk_addr.push_back(addr);
          chunk_nbytes.push_back(nbytes);
          chunk_qm.push_back(job.qm[u]);
          chunk_written.push_back(0);
          chunk_accept.push_back(0);
          for (int i = 0; i < nbytes; i++) begin
            if (exp_owner.exists(addr + 64'(i)))
              $fatal(1, "bench placed two buffers over each other");
            exp_owner[addr+64'(i)] = job.index;
            exp_chunk[addr+64'(i)] = id;
            exp_value[addr+64'(i)] = 8'($urandom);
          end
          for (longint unsigned b = addr >> 5; b <= (addr + 64'(nbytes) - 1) >> 5; b++) begin
            if (err_beat.exists(b)) job.err_expected = 1'b1;
          end
        end
      end
    end
    job.num_chunks = chunk_addr.size() - job.first_chunk;
    for (int i = 0; i < CplBytes; i++) begin
      exp_owner[job.cpl_addr+64'(i)] = CplJob + job.index;
      exp_chunk[job.cpl_addr+64'(i)] = -1;
      exp_value[job.cpl_addr+64'(i)] = 8'($urandom);
    end
  endtask

  // Contexts and starts are queued for the falling-edge drivers at the end of the module. The
  // starter can set a slot's context in the time step in which the completer clears it, and two
  // such writes are applied by Verilator in code order rather than in the order they ran.
  typedef struct {
    slot_t    slot;
    job_ctx_t ctx;
  } ctx_request_t;

  ctx_request_t ctx_q[$];
  slot_t start_q[$];

  // job engine: start jobs in alternate slots as slots free up
  task automatic starter(int first, int count);
    for (int k = first; k < first + count; k++) begin
      tb_job job = jobs[k];
      int slot = slot_next % Slots;
      ctx_request_t request;
      slot_next++;
      while (slot_busy[slot]) step();
      job.slot = slot;
      slot_busy[slot] = 1'b1;
      request.slot = slot_t'(slot);
      request.ctx = '0;
      request.ctx.valid = 1'b1;
      request.ctx.nsc = NscWidth'(job.nsc);
      request.ctx.groups = GroupWidth'(job.groups);
      request.ctx.nsym = SymWidth'(job.nsym);
      request.ctx.users = UserCntWidth'(job.users);
      request.ctx.columns = UserCntWidth'(job.columns);
      for (int u = 0; u < Users; u++) begin
        request.ctx.qm[u] = QmWidth'(job.qm[u]);
        request.ctx.llr_base[u] = addr_t'(job.base[u]);
      end
      ctx_q.push_back(request);
      start_q.push_back(slot_t'(slot));
      step();
      @(negedge clk);
      if (eoj[slot] || err[slot]) fail($sformatf("slot %0d flags not cleared by job_start", slot));
      @(posedge clk);
      started_q.push_back(k);
      active_q.push_back(k);
    end
  endtask

  task automatic drive_chunk(chunk_t value, output longint unsigned accepted);
    bit taken;
    if ($urandom_range(99) < gap_percent) begin
      chunk_valid <= 1'b0;
      repeat (1 + $urandom_range(6)) step();
    end
    chunk_valid <= 1'b1;
    chunk <= value;
    do begin
      @(negedge clk);
      taken = chunk_ready;
      accepted = cycle;
      @(posedge clk);
    end while (!taken);
  endtask

  // valid stays high between back-to-back chunks; a second nonblocking write to it in the
  // same step is not ordered reliably by every simulator
  task automatic idle_chunk();
    chunk_valid <= 1'b0;
    step();
  endtask

  // every chunk taken from the cycle after kill_cycle on must be dropped
  task automatic raise_kill(tb_job job);
    chunk_valid <= 1'b0;
    @(negedge clk);
    job.kill_cycle = cycle;
    @(posedge clk);
    kill[job.slot] <= 1'b1;
  endtask

  // LLR unit: chunks of started jobs in order, then the end-of-job token
  task automatic source(int count);
    for (int n = 0; n < count; n++) begin
      tb_job job;
      int id;
      int sent;
      bit killed;
      while (started_q.size() == 0) idle_chunk();
      job = jobs[started_q.pop_front()];
      id = job.first_chunk;
      sent = 0;
      killed = 1'b0;
      for (int g = 0; g < job.groups; g++) begin
        for (int s = 0; s < job.nsym; s++) begin
          for (int u = 0; u < job.users; u++) begin
            chunk_t value;
            longint unsigned accepted;
            if (job.kill && !killed && sent == job.kill_after) begin
              killed = 1'b1;
              raise_kill(job);
            end
            if (job.kill && sent >= job.kill_after + job.extra_after_kill) begin
              id++;
              continue;
            end
            value = '0;
            value.slot = slot_t'(job.slot);
            value.group = group_t'(g);
            value.symbol = SymWidth'(s);
            value.user = UserIdxWidth'(u);
            value.nbytes = ChunkCountWidth'(chunk_nbytes[id]);
            for (int i = 0; i < chunk_nbytes[id]; i++) begin
              value.bytes[i] = exp_value[chunk_addr[id]+64'(i)];
            end
            drive_chunk(value, accepted);
            chunk_accept[id] = accepted;
            cov_lanes[qm_index(job.qm[u])] |= 1 << (chunk_nbytes[id] / job.qm[u] / 4 - 1);
            id++;
            sent++;
          end
        end
      end
      if (job.kill && !killed) raise_kill(job);
      begin
        chunk_t token;
        longint unsigned accepted;
        token = '0;
        token.eoj = 1'b1;
        token.slot = slot_t'(job.slot);
        drive_chunk(token, accepted);
      end
    end
    idle_chunk();
  endtask

  // finish each job once eoj and idle are both high, then write its completion entry
  task automatic check_job(tb_job job);
    int open = open_bursts.exists(job.index) ? open_bursts[job.index] : 0;
    if (open != 0) fail($sformatf("job %0d: idle with %0d responses outstanding", job.index, open));
    for (int c = job.first_chunk; c < job.first_chunk + job.num_chunks; c++) begin
      longint unsigned addr = chunk_addr[c];
      int nbytes = chunk_nbytes[c];
      if (job.kill) begin
        if (chunk_written[c] != 0 && chunk_written[c] != nbytes) begin
          fail($sformatf("job %0d: killed chunk at %h written in part", job.index, addr));
        end
        if (chunk_accept[c] != 0 && chunk_accept[c] >= job.kill_cycle && chunk_written[c] != 0) begin
          fail($sformatf("job %0d: chunk taken after the kill was written", job.index));
        end
        if (chunk_accept[c] != 0 && chunk_written[c] == 0) cov_killed_dropped++;
        if (chunk_accept[c] != 0 && chunk_written[c] == nbytes) cov_killed_written++;
      end else if (chunk_written[c] != nbytes) begin
        fail($sformatf(
             "job %0d: chunk at %h has %0d of %0d bytes", job.index, addr, chunk_written[c], nbytes
             ));
      end else begin
        cov_offset[qm_index(chunk_qm[c])][addr%BeatBytes]++;
        if ((addr >> 12) != ((addr + 64'(nbytes) - 1) >> 12)) cov_split++;
      end
    end
    if (!job.kill && err[job.slot] != job.err_expected) begin
      fail($sformatf("job %0d: err_o %0b, expected %0b", job.index, err[job.slot], job.err_expected
           ));
    end
    if (!job.kill && job.err_expected) cov_err_jobs++;
  endtask

  task automatic completer(int count);
    for (int n = 0; n < count; n++) begin
      tb_job job;
      longint unsigned start;
      bit done;
      ctx_request_t request;
      while (active_q.size() == 0) step();
      job   = jobs[active_q.pop_front()];
      start = cycle;
      do begin
        @(negedge clk);
        if (cycle - start > TimeoutCycles) $fatal(1, "job %0d never finished", job.index);
        done = eoj[job.slot] && idle[job.slot];
        if (done) begin
          check_job(job);
          job_done[job.index] = 1'b1;
        end
        @(posedge clk);
      end while (!done);
      cpl_req_valid <= 1'b1;
      cpl_req.addr  <= addr_t'(job.cpl_addr);
      for (int i = 0; i < CplBytes; i++) begin
        cpl_req.data[8*i+:8] <= exp_value[job.cpl_addr+64'(i)];
      end
      do begin
        @(negedge clk);
        done = cpl_req_ready;
        @(posedge clk);
      end while (!done);
      cpl_req_valid <= 1'b0;
      start = cycle;
      do begin
        @(negedge clk);
        if (cycle - start > TimeoutCycles)
          $fatal(1, "no completion response for job %0d", job.index);
        done = cpl_rsp_valid;
        if (done) begin
          if (cpl_rsp_err != job.cpl_err_expected) begin
            fail($sformatf("job %0d: completion error %0b", job.index, cpl_rsp_err));
          end
          if (cpl_rsp_err) cov_cpl_err++;
          for (int i = 0; i < CplBytes; i++) begin
            if (!written.exists(job.cpl_addr + 64'(i))) fail("completion entry not written whole");
          end
          job_done[CplJob+job.index] = 1'b1;
        end
        @(posedge clk);
      end while (!done);
      kill[job.slot] <= 1'b0;
      request.slot = slot_t'(job.slot);
      request.ctx = job_ctx[job.slot];
      request.ctx.valid = 1'b0;
      ctx_q.push_back(request);
      slot_busy[job.slot] = 1'b0;
    end
  endtask

  task automatic run_phase(string name, int count, int pair_base, bit near_page, bit with_err,
                           int kill_percent);
    int first = jobs.size();
    for (int k = 0; k < count; k++) begin
      tb_job job = make_job(
          first + k, pair_base < 0 ? -1 : pair_base + Users * k, near_page, with_err
      );
      if ($urandom_range(99) < kill_percent) begin
        job.kill = 1'b1;
        job.kill_after = $urandom_range(job.users * job.groups * job.nsym);
        job.extra_after_kill = $urandom_range(4);
      end
      jobs.push_back(job);
      build_chunks(job);
    end
    fork
      starter(first, count);
      source(count);
      completer(count);
    join
    $display("phase %s: %0d jobs done at cycle %0d, peak outstanding %0d", name, count, cycle,
             out_peak);
  endtask

  // Every user of the build at 256-QAM over 192 subcarriers, with new buffers whose offset
  // within a beat steps from user to user.
  function automatic void widen_job(tb_job job, int nsym, int offset, int offset_step);
    job.users = Users;
    job.columns = Users;
    job.nsc = 192;
    job.nsym = nsym;
    job.groups = 12;
    for (int u = 0; u < Users; u++) begin
      job.qm[u]   = 8;
      job.base[u] = place(job.nsym * job.nsc * 8, offset + offset_step * u, 1'b0);
    end
  endfunction

  // back-to-back chunks of one large job with 200-cycle responses
  task automatic throughput();
    tb_job job;
    int first = jobs.size();
    longint unsigned t_first;
    longint unsigned t_last;
    real per64;
    aw_drop_n = 0;
    w_drop_n = 0;
    b_drop_n = 0;
    b_lat_min = 200;
    b_lat_max = 200;
    gap_percent = 0;
    job = make_job(first, -1, 1'b0, 1'b0);
    alloc_next += 64'h10000;
    widen_job(job, 4, 7, 2);
    jobs.push_back(job);
    build_chunks(job);
    out_peak = 0;
    fork
      starter(first, 1);
      source(1);
      completer(1);
    join
    t_first = chunk_accept[job.first_chunk+ThroughputWarmup];
    t_last  = chunk_accept[job.first_chunk+job.num_chunks-1];
    per64   = 64.0 * real'(job.num_chunks - 1 - ThroughputWarmup) / real'(t_last - t_first);
    $display("throughput: %0.2f chunks of %0d beats per 64 cycles, peak outstanding %0d", per64,
             (128 + BeatBytes - 1) / BeatBytes + 1, out_peak);
    if (per64 < MinChunksPer64)
      fail($sformatf("throughput %0.2f below %0.1f", per64, MinChunksPer64));
    if (out_peak != MaxOutstanding)
      fail($sformatf("peak of %0d bursts outstanding, %0d allowed", out_peak, MaxOutstanding));
  endtask

  // The entry of a job is held on its way to the AW channel. Without started, cpl_hold rises in
  // the cycle after cpl_req is taken, so the entry is still in the issue stage. With started,
  // AWREADY is opened one cycle at a time until the entry's AW waits on the bus, and cpl_hold
  // rises then.
  task automatic hold_entry(tb_job job, bit started, int cycles, output longint unsigned taken,
                            output longint unsigned dropped);
    longint unsigned entry_beat = job.cpl_addr & ~64'(BeatBytes - 1);
    bit on_bus = 1'b0;
    bit accepted = 1'b0;
    int checked = 0;

    @(negedge clk);
    while (!(cpl_req_valid && 64'(cpl_req.addr) == job.cpl_addr)) @(negedge clk);
    if (started) aw_stall = 1'b1;
    while (!cpl_req_ready) @(negedge clk);
    taken = cycle;

    if (started) begin
      for (int i = 0; i < 1000 && !on_bus; i++) begin
        @(negedge clk);
        on_bus = axi_req.aw_valid && 64'(axi_req.aw.addr) == entry_beat;
        if (on_bus && axi_rsp.aw_ready)
          fail($sformatf("job %0d: entry AW taken before the hold", job.index));
        aw_stall = !(axi_req.aw_valid && !on_bus && aw_stall);
      end
      if (!on_bus) fail($sformatf("job %0d: entry AW never reached the bus", job.index));
    end

    @(posedge clk);
    cpl_hold <= 1'b1;
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      if (!started) begin
        held_owner = CplJob + job.index;
        if (i == 0) held_from = cycle;
        held_until = cycle;
      end
      if (axi_req.aw_valid && 64'(axi_req.aw.addr) == entry_beat) begin
        if (axi_rsp.aw_ready) accepted = 1'b1;
        if (!started) fail($sformatf("job %0d: entry AW while the entry is held", job.index));
      end
      if (!started && !axi_req.aw_valid) begin
        checked++;
        if (!act) fail($sformatf("job %0d: act_o low while the entry is held", job.index));
      end
      if (started && i == cycles / 2) aw_stall = 1'b0;
      dropped = cycle + 1;
      @(posedge clk);
    end
    cpl_hold <= 1'b0;
    aw_stall = 1'b0;

    if (started && !accepted)
      fail($sformatf("job %0d: started entry AW not taken during the hold", job.index));
    if (!started && checked == 0) fail($sformatf("job %0d: act_o never checked", job.index));
    $display(
        "hold of job %0d: entry taken in cycle %0d, held until %0d, act_o checked in %0d cycles",
        job.index, taken, dropped, checked);
  endtask

  // a small job whose entry is held while the chunks of a large job in the other slot queue
  // behind it
  task automatic hold_case(bit started, int cycles);
    int first = jobs.size();
    tb_job entry_job;
    tb_job behind;
    longint unsigned taken;
    longint unsigned dropped;
    int position = -1;
    int last_chunk = -1;
    int waited = 0;

    aw_drop_n = 0;
    w_drop_n = 0;
    b_drop_n = 0;
    b_lat_min = 20;
    b_lat_max = 60;
    gap_percent = 0;
    entry_job = make_job(first, -1, 1'b0, 1'b0);
    behind = make_job(first + 1, -1, 1'b0, 1'b0);
    widen_job(behind, 2, 0, 3);
    jobs.push_back(entry_job);
    jobs.push_back(behind);
    build_chunks(entry_job);
    build_chunks(behind);

    burst_owner.delete();
    burst_chunk.delete();
    burst_log = 1'b1;
    fork
      starter(first, 2);
      source(2);
      completer(2);
      hold_entry(entry_job, started, cycles, taken, dropped);
    join
    burst_log = 1'b0;

    // chunks of the large job in order, none taken after the entry written ahead of it, and some
    // taken before the hold fell written after it
    foreach (burst_owner[i]) begin
      int id = burst_chunk[i];
      if (burst_owner[i] == CplJob + entry_job.index) position = i;
      if (burst_owner[i] != behind.index) continue;
      if (id < last_chunk) fail($sformatf("chunk %0d written after chunk %0d", id, last_chunk));
      if (!started && position < 0 && chunk_accept[id] >= taken) begin
        fail($sformatf(
             "chunk %0d taken in cycle %0d written before the entry taken in cycle %0d",
             id,
             chunk_accept[id],
             taken
             ));
      end
      if (id != last_chunk && position >= 0 && chunk_accept[id] < dropped) waited++;
      last_chunk = id;
    end
    if (position < 0) fail($sformatf("job %0d: entry not written", entry_job.index));
    if (!started && waited == 0) fail("no chunk waited behind the held entry");
    $display("hold%s: %0d chunks taken before the hold fell and written after the entry",
             started ? " after the AW" : "", waited);
  endtask

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    job_ctx = '0;
    job_start = '0;
    kill = '0;
    chunk_valid = 1'b0;
    chunk = '0;
    cpl_req_valid = 1'b0;
    cpl_req = '0;
    cpl_hold = 1'b0;
    foreach (cov_offset[q, o]) cov_offset[q][o] = 0;
    foreach (cov_lanes[q]) cov_lanes[q] = 0;
    repeat (5) step();
    rst_n <= 1'b1;
    repeat (5) step();

    if ($test$plusargs("hold")) begin
      hold_case(1'b0, 400);
      hold_case(1'b0, 1500);
      hold_case(1'b1, 400);
      if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
      $display("TEST PASSED");
      $finish;
    end

    if ($test$plusargs("aw_waits_w")) begin
      aw_waits_w = 1'b1;
      w_drop_n   = 3;
      b_lat_min  = 20;
      b_lat_max  = 100;
      run_phase("aw_waits_w", 8, -1, 1'b1, 1'b0, 0);
      if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
      $display("TEST PASSED");
      $finish;
    end

    aw_drop_n = 7;
    w_drop_n = 5;
    b_drop_n = 3;
    b_lat_min = 20;
    b_lat_max = 250;
    gap_percent = 30;
    run_phase("offsets", 16, 0, 1'b0, 1'b0, 0);

    run_phase("pages", 10, -1, 1'b1, 1'b0, 0);

    gap_percent = 0;
    aw_drop_n = 3;
    w_drop_n = 3;
    run_phase("back_to_back", 12, -1, 1'b0, 1'b0, 0);

    w_drop_n  = 2;
    b_lat_min = 100;
    b_lat_max = 300;
    run_phase("kill", 12, -1, 1'b0, 1'b0, 60);

    w_drop_n = 5;
    b_lat_min = 20;
    b_lat_max = 250;
    gap_percent = 20;
    run_phase("errors", 10, -1, 1'b1, 1'b1, 0);

    gap_percent = 10;
    interference_percent = 100;
    run_phase("interference", 8, -1, 1'b0, 1'b0, 0);
    interference_percent = 0;

    throughput();

    repeat (400) step();
    if (act_count != b_count)
      fail($sformatf("act_o pulsed %0d times for %0d responses", act_count, b_count));
    if (out_now != 0) fail("responses outstanding at the end");
    if (w_data_q.size() != 0)
      fail($sformatf("%0d W beats without an AW at the end", w_data_q.size()));
    if (cov_w_ahead == 0) fail("no W beat was taken ahead of its AW");
    foreach (cov_offset[q, o]) begin
      if (cov_offset[q][o] == 0) fail($sformatf("no chunk of Q=%0d at offset %0d", 2 * q + 2, o));
    end
    foreach (cov_lanes[q]) begin
      if (cov_lanes[q] != 32'hf)
        fail($sformatf("Q=%0d lane counts seen %b", 2 * q + 2, cov_lanes[q]));
    end
    if (cov_split == 0) fail("no chunk crossed a 4 KB boundary");
    if (cov_killed_dropped == 0) fail("no chunk of a killed job was dropped");
    if (cov_err_jobs == 0) fail("no job saw an error response");
    if (cov_cpl_err == 0) fail("no completion entry saw an error response");
    if (cov_both_slots_busy == 0) fail("the two slots never overlapped");
    if (cov_interference == 0) fail("no job carried interference columns");
    $display(
        "coverage: %0d chunks across 4 KB, killed chunks %0d dropped and %0d written, %0d error jobs, %0d completion errors",
        cov_split, cov_killed_dropped, cov_killed_written, cov_err_jobs, cov_cpl_err);
    $display("coverage: %0d W beats taken ahead of their AW", cov_w_ahead);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  // slot contexts, driven like the starts
  always @(negedge clk) begin
    job_ctx_array_t next;
    next = job_ctx;
    while (ctx_q.size() != 0) begin
      ctx_request_t request;
      request = ctx_q.pop_front();
      next[request.slot] = request.ctx;
    end
    if (next != job_ctx) job_ctx <= next;
  end

  `include "job_start_driver.svh"

endmodule
