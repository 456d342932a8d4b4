module tb;
  import lup_pkg::*;

  localparam int unsigned BeatBytes = RdDataWidth / 8;
  localparam int unsigned VectorBytes = 256;
  localparam int unsigned MaxOutstanding = 16;
  localparam int unsigned MaxBurstBeats = 16;
  localparam longint unsigned WindowBits = 24;
  localparam longint unsigned DescWindow = 64'hF0 << WindowBits;
  localparam longint unsigned YOffset = 64'h80000;
  localparam int unsigned KillDelay = 3;
  localparam int unsigned LateArLimit = 2;
  localparam int unsigned BusyDropLimit = 8;
  localparam longint ScenarioTimeout = 200000;

  localparam int KindH = 0;
  localparam int KindY = 1;
  localparam int KindEoj = 2;
  localparam int KindPrefetch = 3;

  typedef struct {
    int kind;
    int group;
    int index;
    int beats;
    longint unsigned addr;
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

  class job_c;
    int id;
    int slot;
    int users;
    bit stride15;
    int groups;
    int last_lanes;
    int nsym;
    longint unsigned h_base;
    longint unsigned y_base;
    longint unsigned y_pitch;
    longint start_cycle;
    longint kill_cycle;
    longint eoj_cycle;
    bit killed;
    bit aborted;
    bit has_err;
    bit eoj_seen;
    bit done;
    bit first_seg_seen;
    bit err_hit;
    int err_pulses;
    int late_ars;
    int segs_seen;
    int prefetched;
    int h0_count;
    exp_seg_t exp[$];

    // expectations from the memory layout, lane by lane
    function void build();
      int bp_lanes [$];
      int first_bp;
      exp.delete();
      bp_lanes = stride15 ? '{0, 15} : '{0, 5, 10, 15};
      first_bp = 0;
      for (int g = 0; g <= groups; g++) begin
        int lanes;
        int bps;
        int seg_bps[$];
        if (g < groups) begin
          lanes = (g == groups - 1) ? last_lanes : 16;
          bps   = 0;
          foreach (bp_lanes[i]) if (bp_lanes[i] < lanes) bps++;
          if (stride15 || bps <= 2) seg_bps = '{bps};
          else seg_bps = '{2, bps - 2};
          if (g == 0) h0_count = seg_bps.size();
          // H segments of group g come before the Y data of group g-1
          foreach (seg_bps[h]) begin
            exp_seg_t e;
            e.kind  = KindH;
            e.group = g;
            e.index = h;
            e.beats = 2 * users * seg_bps[h];
            e.addr  = h_base + longint'(first_bp * users * VectorBytes);
            first_bp += seg_bps[h];
            exp.push_back(e);
          end
        end else begin
          exp_seg_t e;
          e = '{kind: KindPrefetch, group: 0, index: 0, beats: 0, addr: 0};
          exp.push_back(e);
        end
        if (g > 0) begin
          int data_lanes = (g - 1 == groups - 1) ? last_lanes : 16;
          for (int s = 0; s < nsym; s++) begin
            exp_seg_t e;
            e.kind  = KindY;
            e.group = g - 1;
            e.index = s;
            e.beats = 2 * data_lanes;
            e.addr  = y_base + longint'(s) * y_pitch + 64'((g - 1) * 16 * VectorBytes);
            exp.push_back(e);
          end
        end
      end
      begin
        exp_seg_t e;
        e = '{kind: KindEoj, group: 0, index: 0, beats: 0, addr: 0};
        exp.push_back(e);
      end
    endfunction

    function bit owns(longint unsigned addr);
      return (addr >> WindowBits) == 64'(id + 1);
    endfunction
  endclass

  logic clk;
  logic rst_n;
  longint cycle;
  int errors;

  axi_rd_req_t axi_req;
  axi_rd_rsp_t axi_rsp;
  logic desc_req_valid;
  logic desc_req_ready;
  addr_t desc_req_addr;
  logic desc_rsp_valid;
  logic [RdDataWidth-1:0] desc_rsp_data;
  logic desc_rsp_err;
  job_ctx_array_t job_ctx;
  job_start_t job_start;
  logic [Slots-1:0] kill;
  logic stg_wr_valid;
  logic [StgAddrWidth-1:0] stg_wr_addr;
  logic [RdDataWidth-1:0] stg_wr_data;
  logic stg_free_valid;
  logic [StgAddrWidth:0] stg_free_words;
  logic seg_valid;
  logic seg_ready;
  seg_t seg;
  logic [Slots-1:0] busy;
  logic [Slots-1:0] rd_err;
  logic act;

  lup_rd_dma #(
      .Cfg         (CfgFr2),
      .axi_rd_req_t(axi_rd_req_t),
      .axi_rd_rsp_t(axi_rd_rsp_t)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .axi_rd_req_o    (axi_req),
      .axi_rd_rsp_i    (axi_rsp),
      .desc_req_valid_i(desc_req_valid),
      .desc_req_ready_o(desc_req_ready),
      .desc_req_addr_i (desc_req_addr),
      .desc_rsp_valid_o(desc_rsp_valid),
      .desc_rsp_data_o (desc_rsp_data),
      .desc_rsp_err_o  (desc_rsp_err),
      .job_ctx_i       (job_ctx),
      .job_start_i     (job_start),
      .kill_i          (kill),
      .stg_wr_valid_o  (stg_wr_valid),
      .stg_wr_addr_o   (stg_wr_addr),
      .stg_wr_data_o   (stg_wr_data),
      .stg_free_valid_i(stg_free_valid),
      .stg_free_words_i(stg_free_words),
      .seg_valid_o     (seg_valid),
      .seg_ready_i     (seg_ready),
      .seg_o           (seg),
      .busy_o          (busy),
      .rd_err_o        (rd_err),
      .act_o           (act)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic void fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endfunction

  // address-derived beat contents
  function automatic logic [RdDataWidth-1:0] pattern(longint unsigned addr);
    logic [RdDataWidth-1:0] p;
    for (int w = 0; w < RdDataWidth / 32; w++) begin
      p[32*w+:32] = 32'(addr >> 7) ^ (32'(w) << 26) ^ (32'(addr >> 31) * 32'h9e3779b9);
    end
    return p;
  endfunction

  // memory model settings
  int latency;
  longint ar_stall_until;
  int ar_drop_every;
  int r_gap_every;
  int seg_ready_pct;
  int free_delay_min;
  int free_delay_max;
  bit err_addr[longint unsigned];

  // jobs
  job_c jobs[$];
  job_c order[$];
  job_c in_slot[Slots];
  int next_slot;
  int next_id;
  longint kill_at[Slots];

  // statistics of the run
  int crossing_segs;
  int partial_seen[2][17];
  longint r_beats;
  longint act_count;

  // ------------------------------------------------------------------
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
        r_beat.resp <= err_addr.exists(a) ? AxiRespSlverr : AxiRespOkay;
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

  // ------------------------------------------------------------------
  // descriptor requester
  longint unsigned desc_exp_addr[$];
  int desc_done;

  task automatic desc_fetch(longint unsigned addr);
    desc_req_valid <= 1'b1;
    desc_req_addr  <= addr_t'(addr);
    @(posedge clk);
    while (!desc_req_ready) @(posedge clk);
    desc_exp_addr.push_back(addr);
    desc_req_valid <= 1'b0;
  endtask

  always @(posedge clk) begin
    if (rst_n && desc_rsp_valid) begin
      if (desc_exp_addr.size() == 0) begin
        fail("descriptor response without a request");
      end else begin
        automatic longint unsigned a = desc_exp_addr.pop_front();
        if (desc_rsp_data !== pattern(a)) fail($sformatf("descriptor data of %h", a));
        if (desc_rsp_err !== err_addr.exists(a)) fail($sformatf("descriptor error flag of %h", a));
        desc_done++;
      end
    end
  end

  // ------------------------------------------------------------------
  // staging consumer
  logic [RdDataWidth-1:0] stg_mem[StagingWords];
  bit owned[StagingWords];
  free_t free_q[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_ready <= 1'b0;
      stg_free_valid <= 1'b0;
      stg_free_words <= '0;
      free_q.delete();
      foreach (owned[i]) owned[i] = 1'b0;
    end else begin
      if (stg_wr_valid) begin
        if (owned[stg_wr_addr]) fail($sformatf("staging word %0d written while held", stg_wr_addr));
        stg_mem[stg_wr_addr] = stg_wr_data;
        r_beats++;
      end

      if (seg_valid && seg_ready) take_segment(seg);

      begin
        automatic int words = 0;
        for (int i = free_q.size() - 1; i >= 0; i--) begin
          if (free_q[i].due <= cycle) begin
            for (int b = 0; b < free_q[i].words; b++) owned[(free_q[i].base+b)%StagingWords] = 1'b0;
            words += free_q[i].words;
            free_q.delete(i);
          end
        end
        stg_free_valid <= words != 0;
        stg_free_words <= (StgAddrWidth + 1)'(words);
      end

      seg_ready <= $urandom_range(99) < seg_ready_pct;
    end
  end

  function automatic void take_segment(seg_t s);
    job_c cur;
    job_c job;
    exp_seg_t e;
    string tag;

    tag = $sformatf("segment kind %0d slot %0d group %0d index %0d", s.kind, s.slot, s.group,
                    s.index);
    if (!busy[s.slot]) fail({tag, ": busy low while a segment is unpushed"});
    job = in_slot[s.slot];
    if (job == null || order.size() == 0) begin
      fail({tag, ": no job in that slot"});
      return;
    end
    cur = order[0];
    job.segs_seen++;
    job.first_seg_seen = 1'b1;

    if (job != cur) begin
      // next job's H(0), only at the prefetch point of the current job
      if (order.size() < 2 || order[1] != job) begin
        fail({tag, ": segment of a job out of order"});
        return;
      end
      if (cur.exp.size() == 0 || cur.exp[0].kind != KindPrefetch)
        fail({tag, ": next job's segment before the prefetch point"});
      if (s.kind != SegH || s.group != '0)
        fail({tag, ": only H(0) of the next job may be prefetched"});
      job.prefetched++;
    end else if (job.exp.size() > 0 && job.exp[0].kind == KindPrefetch) begin
      check_prefetch(cur);
      void'(job.exp.pop_front());
    end

    if (s.kind == SegEoj) begin
      if (job != cur) fail({tag, ": end of job out of order"});
      if (!job.killed && !(job.exp.size() == 1 && job.exp[0].kind == KindEoj))
        fail($sformatf("%s: end of job with %0d segments missing", tag, job.exp.size() - 1));
      if (s.beats != '0) fail({tag, ": end of job carries beats"});
      job.exp.delete();
      job.eoj_seen  = 1'b1;
      job.eoj_cycle = cycle;
      void'(order.pop_front());
      return;
    end

    if (job.exp.size() == 0) begin
      fail({tag, ": more segments than expected"});
      return;
    end
    e = job.exp.pop_front();
    if (e.kind != int'(s.kind) || e.group != int'(s.group) || e.index != int'(s.index)
        || e.beats != int'(s.beats)) begin
      fail($sformatf(
           "%s beats %0d: expected kind %0d group %0d index %0d beats %0d",
           tag,
           s.beats,
           e.kind,
           e.group,
           e.index,
           e.beats
           ));
      return;
    end

    if ((e.addr >> 12) != ((e.addr + longint'(e.beats * BeatBytes) - 1) >> 12)) crossing_segs++;
    if (e.kind == KindY && e.group == job.groups - 1 && e.index == 0)
      partial_seen[job.stride15][e.beats/2] = 1;

    begin
      bit hit = 1'b0;
      for (int b = 0; b < e.beats; b++) hit |= err_addr.exists(e.addr + longint'(b * BeatBytes));
      if (s.err) begin
        if (!hit && !job.err_hit && !job.killed) fail({tag, ": error flag without a cause"});
      end else begin
        if (hit) fail({tag, ": errored beat in a segment without error flag"});
        for (int b = 0; b < e.beats; b++) begin
          longint unsigned a = e.addr + longint'(b * BeatBytes);
          if (stg_mem[(int'(s.base)+b)%StagingWords] !== pattern(a))
            fail($sformatf(
                 "%s: staged word %0d holds the wrong data for %h (%h, expected %h)",
                 tag,
                 b,
                 a,
                 stg_mem[(int'(s.base)+b)%StagingWords][31:0],
                 pattern(
                     a
                 ) [31:0]
                 ));
        end
      end
      if (hit) job.err_hit = 1'b1;
    end

    for (int b = 0; b < e.beats; b++) begin
      int w = (int'(s.base) + b) % StagingWords;
      if (owned[w]) fail({tag, ": segment overlaps a held staging word"});
      owned[w] = 1'b1;
    end
    begin
      free_t f;
      f.due   = cycle + longint'($urandom_range(free_delay_max, free_delay_min));
      f.words = e.beats;
      f.base  = int'(s.base);
      free_q.push_back(f);
    end
  endfunction

  // the prefetch was skipped: allowed only if the next job cannot have started in time
  function automatic void check_prefetch(job_c cur);
    job_c next;
    if (order.size() < 2) return;
    next = order[1];
    if (next.killed) return;
    if (next.prefetched != 0 && next.prefetched != next.h0_count)
      fail($sformatf(
           "job %0d prefetched only %0d of %0d H(0) segments",
           next.id,
           next.prefetched,
           next.h0_count
           ));
    if (next.prefetched == 0 && next.start_cycle <= cur.start_cycle + 1)
      fail($sformatf("job %0d started with job %0d but was not prefetched", next.id, cur.id));
  endfunction

  // ------------------------------------------------------------------
  // job engine stub
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill <= '0;
      r_taken_q <= 1'b0;
      foreach (kill_at[s]) kill_at[s] = -1;
    end else begin
      if (act !== r_taken_q) fail("act does not follow R beats");
      r_taken_q <= r_valid && axi_req.r_ready;
      if (act) act_count++;

      for (int s = 0; s < Slots; s++) begin
        automatic job_c job = in_slot[s];
        if (rd_err[s]) begin
          if (job == null) begin
            fail("read error pulse on an empty slot");
          end else begin
            job.err_pulses++;
            if (job.err_pulses > 1)
              fail($sformatf("job %0d: more than one read error pulse", job.id));
            if (!job.has_err) fail($sformatf("job %0d: read error pulse without an error", job.id));
            if (kill_at[s] < 0 && !job.killed) kill_at[s] = cycle + 64'(KillDelay);
          end
        end
        if (kill_at[s] >= 0 && cycle >= kill_at[s]) begin
          kill_at[s] = -1;
          if (job != null && !job.killed) begin
            kill[s] <= 1'b1;
            job.killed = 1'b1;
            job.kill_cycle = cycle + 1;
          end
        end
        if (job != null && job.eoj_seen) begin
          if (!busy[s]) begin
            job.done   = 1'b1;
            in_slot[s] = null;
            kill[s] <= 1'b0;
          end else if (cycle > job.eoj_cycle + 64'(BusyDropLimit)) begin
            fail($sformatf("job %0d: busy stays high after its end of job", job.id));
            job.eoj_cycle = cycle;
          end
        end
      end
    end
  end

  task automatic start_job(job_c job);
    job_ctx_t ctx;
    job.slot  = next_slot;
    next_slot = (next_slot + 1) % Slots;
    while (in_slot[job.slot] != null) @(posedge clk);
    job.build();
    ctx = '0;
    ctx.valid = 1'b1;
    ctx.nsc = NscWidth'((job.groups - 1) * 16 + job.last_lanes);
    ctx.groups = GroupWidth'(job.groups);
    ctx.last_mask = lane_mask_t'((1 << job.last_lanes) - 1);
    ctx.nsym = SymWidth'(job.nsym);
    ctx.users = UserCntWidth'(job.users);
    ctx.stride15 = job.stride15;
    ctx.h_base = addr_t'(job.h_base);
    ctx.y_base = addr_t'(job.y_base);
    ctx.y_pitch = addr_t'(job.y_pitch);
    in_slot[job.slot] = job;
    job_ctx[job.slot] <= ctx;
    job_start.valid <= 1'b1;
    job_start.slot <= slot_t'(job.slot);
    job.start_cycle = cycle;
    order.push_back(job);
    @(posedge clk);
    job_start <= '0;
  endtask

  function automatic job_c new_job(int users, bit stride15, int groups, int last_lanes, int nsym,
                                   longint unsigned h_offset = 0, longint unsigned y_offset = 0,
                                   longint unsigned pitch_extra = 128);
    job_c job = new();
    longint unsigned window = 64'(next_id + 1) << WindowBits;
    job.id = next_id++;
    job.users = users;
    job.stride15 = stride15;
    job.groups = groups;
    job.last_lanes = last_lanes;
    job.nsym = nsym;
    job.h_base = window + h_offset;
    job.y_base = window + YOffset + y_offset;
    job.y_pitch = longint'(groups * 16 * VectorBytes) + pitch_extra;
    jobs.push_back(job);
    return job;
  endfunction

  task automatic wait_done(string name);
    longint limit = cycle + ScenarioTimeout;
    forever begin
      bit all_done = 1'b1;
      foreach (jobs[i]) if (!jobs[i].done) all_done = 1'b0;
      if (all_done && desc_req_valid == 1'b0 && desc_exp_addr.size() == 0) break;
      if (cycle > limit) begin
        fail({name, ": timed out"});
        foreach (jobs[i])
        if (!jobs[i].done)
          $display(
              "  job %0d slot %0d: %0d segments seen, %0d expected left, eoj %0d",
              jobs[i].id,
              jobs[i].slot,
              jobs[i].segs_seen,
              jobs[i].exp.size(),
              jobs[i].eoj_seen
          );
        $fatal(1, "scenario did not finish");
      end
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
    if (busy != '0) fail({name, ": busy after every job completed"});
    if (outstanding != 0) fail({name, ": bursts outstanding after every job completed"});
    foreach (jobs[i]) begin
      if (jobs[i].killed && jobs[i].late_ars > LateArLimit)
        fail($sformatf("job %0d issued %0d bursts after its kill", jobs[i].id, jobs[i].late_ars));
      if (jobs[i].has_err && !jobs[i].aborted && jobs[i].err_pulses != 1)
        fail($sformatf("job %0d: %0d read error pulses", jobs[i].id, jobs[i].err_pulses));
    end
    $display("[%0d] %s: done, %0d errors so far", cycle, name, errors);
    jobs.delete();
  endtask

  task automatic set_memory(int lat, int drop, int gap, int ready_pct, int fmin, int fmax);
    latency = lat;
    ar_drop_every = drop;
    r_gap_every = gap;
    seg_ready_pct = ready_pct;
    free_delay_min = fmin;
    free_delay_max = fmax;
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // ------------------------------------------------------------------
  // scenarios
  initial begin
    job_c   a;
    job_c   b;
    job_c   c;
    longint t0;
    longint beats0;

    cycle = 0;
    ar_stall_until = 0;
    errors = 0;
    next_slot = 0;
    next_id = 0;
    rst_n = 1'b0;
    desc_req_valid = 1'b0;
    desc_req_addr = '0;
    job_ctx = '0;
    job_start = '0;
    set_memory(40, 8, 16, 80, 5, 40);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // one job, full groups
    a = new_job(8, 1'b0, 3, 16, 2);
    start_job(a);
    wait_done("single job");

    // two jobs back to back, the second prefetched
    a = new_job(3, 1'b1, 2, 12, 3);
    b = new_job(5, 1'b0, 2, 4, 2);
    fork
      start_job(a);
      begin
        @(posedge clk);
        start_job(b);
      end
    join
    wait_done("back to back");

    // every partial group size at both strides, with descriptor reads in between
    fork
      begin
        for (int st = 0; st < 2; st++) begin
          for (int q = 1; q <= 4; q++) begin
            a = new_job(
                int'($urandom_range(
                    8, 1
                )),
                st[0],
                int'($urandom_range(
                    3, 1
                )),
                4 * q,
                int'($urandom_range(
                    3, 1))
            );
            start_job(a);
            repeat ($urandom_range(30)) @(posedge clk);
          end
        end
      end
      begin
        for (int i = 0; i < 12; i++) begin
          repeat ($urandom_range(150, 20)) @(posedge clk);
          desc_fetch(DescWindow + longint'(i * 128));
        end
      end
    join
    wait_done("partial groups");
    for (int st = 0; st < 2; st++)
    for (int q = 1; q <= 4; q++)
    if (partial_seen[st][4*q] == 0)
      fail($sformatf("stride %0d, %0d lanes not covered", (st != 0) ? 15 : 5, 4 * q));

    // 4 KB crossings in H and Y, and a descriptor read error
    crossing_segs = 0;
    err_addr[DescWindow+64'h1000] = 1'b1;
    a = new_job(7, 1'b0, 2, 16, 3, 64'h1000 - 64'h180, 64'hF80, 64'h80);
    b = new_job(6, 1'b1, 3, 8, 2, 64'h2000 - 64'h80, 64'h3000 - 64'h100, 64'h180);
    fork
      begin
        start_job(a);
        start_job(b);
      end
      desc_fetch(DescWindow + 64'h1000);
    join
    wait_done("4 KB crossing");
    if (crossing_segs < 4) fail($sformatf("only %0d segments crossed 4 KB", crossing_segs));
    if (desc_done < 13) fail("descriptor responses missing");

    // read error in the last group while the next job is prefetched
    a = new_job(4, 1'b0, 3, 12, 4);
    b = new_job(2, 1'b1, 2, 16, 3);
    a.has_err = 1'b1;
    err_addr[a.y_base+2*16*VectorBytes+a.y_pitch+3*BeatBytes] = 1'b1;
    fork
      start_job(a);
      begin
        @(posedge clk);
        start_job(b);
      end
    join
    wait_done("read error");
    if (!a.killed || a.err_pulses != 1) fail("errored job was not killed by its read error");
    if (b.killed || b.prefetched == 0) fail("next job was not prefetched cleanly");

    // read error in group 0 of the second job while the first still runs
    a = new_job(8, 1'b1, 3, 16, 2);
    b = new_job(3, 1'b0, 2, 8, 3);
    c = new_job(1, 1'b0, 1, 4, 1);
    b.has_err = 1'b1;
    err_addr[b.h_base+64'h80] = 1'b1;
    fork
      start_job(a);
      begin
        @(posedge clk);
        start_job(b);
        start_job(c);
      end
    join
    wait_done("read error in a prefetch");

    // abort in the middle of a job, the next job unaffected
    set_memory(60, 8, 0, 60, 20, 80);
    a = new_job(8, 1'b0, 4, 16, 5);
    b = new_job(4, 1'b0, 2, 12, 2);
    a.has_err = 1'b0;
    fork
      start_job(a);
      begin
        @(posedge clk);
        start_job(b);
      end
      begin
        repeat (400) @(posedge clk);
        a.aborted = 1'b1;
        kill_at[a.slot] = cycle;
      end
    join
    wait_done("abort");
    if (!a.killed) fail("aborted job was not killed");

    // abort right after the start, while the walk is ahead of the AR channel
    set_memory(200, 8, 0, 100, 5, 10);
    a = new_job(1, 1'b1, 1, 4, 13);
    b = new_job(2, 1'b1, 1, 8, 2);
    fork
      begin
        start_job(a);
        start_job(b);
      end
      begin
        while (a.start_cycle == 0) @(posedge clk);
        repeat (4) @(posedge clk);
        ar_stall_until = cycle + 30;
        repeat (10) @(posedge clk);
        a.aborted = 1'b1;
        kill_at[a.slot] = cycle;
      end
    join
    wait_done("abort during an AR stall");
    $display("aborted job: %0d segments, %0d bursts presented after the kill", a.segs_seen,
             a.late_ars);
    if (!a.killed || a.segs_seen > 8) fail("abort did not cut the job short");

    // throughput against a slow memory
    set_memory(200, 8, 0, 100, 30, 30);
    a = new_job(8, 1'b0, 6, 16, 13);
    beats0 = r_beats;
    t0 = cycle;
    start_job(a);
    while (!a.eoj_seen) @(posedge clk);
    begin
      automatic real rate = real'(r_beats - beats0) * real'(BeatBytes) / real'(cycle - t0);
      $display("throughput: %0d beats in %0d cycles, %0.1f bytes per cycle", r_beats - beats0,
               cycle - t0, rate);
      if (rate < 64.0) fail($sformatf("throughput %0.1f bytes per cycle is below 64", rate));
    end
    wait_done("throughput");

    // random jobs, back to back
    set_memory(int'($urandom_range(120, 10)), 8, 8, 70, 1, 60);
    for (int i = 0; i < 10; i++) begin
      a = new_job(
          int'($urandom_range(
              8, 1
          )),
          1'($urandom_range(
              1
          )),
          int'($urandom_range(
              4, 1
          )),
          4 * int'($urandom_range(
              4, 1
          )),
          int'($urandom_range(
              13, 1
          )),
          128 * longint'($urandom_range(
              64
          )),
          128 * longint'($urandom_range(
              64
          )),
          128 * longint'($urandom_range(
              40))
      );
      start_job(a);
      repeat ($urandom_range(40)) @(posedge clk);
    end
    wait_done("random jobs");

    if (act_count != r_beats + longint'(desc_done))
      fail($sformatf("act pulses %0d for %0d beats", act_count, r_beats + 64'(desc_done)));
    if (errors != 0) $fatal(1, "FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
