module tb;
  import lup_pkg::*;

  localparam cfg_t Cfg = CfgFr2;
  localparam int unsigned DescBytes = 128;
  localparam longint unsigned YOffset = 64'h80000;
  localparam longint ScenarioTimeout = 200000;
  localparam int KindPrefetch = 3;

  `include "rd_dma_memory.svh"

  class job_c extends job_base_c;
    bit first_seg_seen;
    bit err_hit;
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
            e.beats = 2 * columns * seg_bps[h];
            e.addr  = h_base + longint'(first_bp * columns * VectorBytes);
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

    // H and Y share the one stream, so nothing is left once the end of job is out
    function int h_left();
      return 0;
    endfunction

    function bit busy_must_fall();
      return 1'b1;
    endfunction

    function string progress();
      return $sformatf("%0d segments seen, %0d expected left", segs_seen, exp.size());
    endfunction
  endclass

  job_c order[$];

  function automatic void queue_job(job_c job);
    order.push_back(job);
  endfunction

  function automatic void forget_jobs();
    order.delete();
  endfunction

  // staging consumer, with the H ring's inputs held quiet
  logic [RdDataWidth-1:0] stg_mem[StagingWords];
  bit owned[];
  free_t free_q[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_ready <= 1'b0;
      hseg_ready <= 1'b0;
      hstg_free_valid <= 1'b0;
      hstg_free_words <= '0;
      stg_free_valid <= 1'b0;
      stg_free_words <= '0;
      free_q.delete();
      owned = new[StagingWords];
    end else begin
      if (stg_wr_valid) begin
        if (owned[stg_wr_addr]) fail($sformatf("staging word %0d written while held", stg_wr_addr));
        stg_mem[stg_wr_addr] = stg_wr_data;
        r_beats++;
      end

      if (seg_valid && seg_ready) take_segment(seg);

      begin
        automatic int words = release_due(free_q, owned);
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
      job.eoj_seen = 1'b1;
      job.eoj_cycle = cycle;
      job.last_seg_cycle = cycle;
      void'(order.pop_front());
      return;
    end

    if (job.exp.size() == 0) begin
      fail({tag, ": more segments than expected"});
      return;
    end
    e = job.exp.pop_front();
    if (!seg_matches(s, e, tag)) return;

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

  `include "rd_dma_jobs.svh"

  task automatic set_memory(int lat, int drop, int gap, int ready_pct, int fmin, int fmax);
    latency = lat;
    ar_drop_every = drop;
    r_gap_every = gap;
    seg_ready_pct = ready_pct;
    free_delay_min = fmin;
    free_delay_max = fmax;
  endtask

  task automatic random_memory();
    set_memory(int'($urandom_range(120, 10)), 8, 8, 70, 1, 60);
  endtask

  // scenarios
  initial begin
    job_c   a;
    job_c   b;
    job_c   c;
    longint t0;
    longint beats0;

    init_bench();
    set_memory(40, 8, 16, 80, 5, 40);
    release_reset();
    if ($test$plusargs("exokay")) begin
      exokay_beats();
      finish_test();
    end

    // one job, full groups
    a = new_job(8, 1'b0, 3, 16, 2);
    start_job(a);
    wait_done("single job");

    // two jobs back to back, the second prefetched
    a = new_job(3, 1'b1, 2, 12, 3);
    b = new_job(5, 1'b0, 2, 4, 2);
    start_next(a, b);
    wait_done("back to back");

    partial_groups();

    // 4 KB crossings in H and Y, and a descriptor read error
    crossing_jobs(7, 6, 0);
    if (crossing_segs < 4) fail($sformatf("only %0d segments crossed 4 KB", crossing_segs));
    if (desc_done < 13) fail("descriptor responses missing");

    // read error in the last group while the next job is prefetched
    a = new_job(4, 1'b0, 3, 12, 4);
    b = new_job(2, 1'b1, 2, 16, 3);
    a.has_err = 1'b1;
    err_addr[a.y_base+2*16*VectorBytes+a.y_pitch+3*BeatBytes] = 1'b1;
    start_next(a, b);
    wait_done("read error");
    if (!a.killed || a.err_pulses != 1) fail("errored job was not killed by its read error");
    if (b.killed || b.prefetched == 0) fail("next job was not prefetched cleanly");

    // read error in group 0 of the second job while the first still runs
    a = new_job(8, 1'b1, 3, 16, 2);
    b = new_job(3, 1'b0, 2, 8, 3);
    c = new_job(1, 1'b0, 1, 4, 1);
    b.has_err = 1'b1;
    err_addr[b.h_base+64'h80] = 1'b1;
    start_next(a, b, c);
    wait_done("read error in a prefetch");

    // abort in the middle of a job, the next job unaffected
    set_memory(60, 8, 0, 60, 20, 80);
    a = new_job(8, 1'b0, 4, 16, 5);
    b = new_job(4, 1'b0, 2, 12, 2);
    a.has_err = 1'b0;
    abort_first(a, b, 400);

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
        abort_job(a);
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

    random_jobs("random jobs", 10, 1'b0);

    // interference vectors behind the users' estimates, U + K at the build's user count and
    // below it, the second job prefetched and the third one without interference vectors
    set_memory(40, 8, 16, 80, 5, 40);
    a = new_irc_job(6, 2, 1'b0, 3, 12, 2);
    b = new_irc_job(1, 7, 1'b1, 2, 16, 3);
    start_next(a, b);
    wait_done("interference vectors");
    if (b.prefetched == 0) fail("job with interference vectors was not prefetched");
    a = new_irc_job(3, 2, 1'b0, 2, 8, 2);
    b = new_irc_job(4, 0, 1'b0, 2, 16, 2);
    c = new_irc_job(2, 6, 1'b1, 1, 16, 1);
    start_next(a, b, c);
    wait_done("column counts changing between jobs");

    // read error on an interference vector of the last group while the next job is prefetched
    a = new_irc_job(5, 3, 1'b0, 3, 16, 4);
    b = new_irc_job(2, 4, 1'b1, 2, 16, 3);
    a.has_err = 1'b1;
    err_addr[a.h_base+longint'((8*8+6)*VectorBytes)+BeatBytes] = 1'b1;
    start_next(a, b);
    wait_done("read error on an interference vector");
    if (!a.killed || a.err_pulses != 1) fail("errored job was not killed by its read error");
    if (b.killed) fail("next job was killed by the error of the job ahead");

    random_jobs("random jobs with interference vectors", 10, 1'b1);

    finish_test();
  end

  `include "rd_dma_start.svh"

endmodule
