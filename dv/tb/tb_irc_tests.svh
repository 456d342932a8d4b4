  // interference-rejection combining

  localparam int unsigned BuildIrc = 3;

  // QPSK LLRs saturate and 256-QAM ones mostly not at this SNR
  localparam real LlrSaturationSnr = 0.0;

  // budgets of the 16-layer build: doorbell to the first Y frame, and the carrier's cycles
  // after its last group's Y frames
  localparam longint unsigned StartBudget = 2000;
  localparam longint unsigned TailBudget = 800;
  localparam longint unsigned FrameCycles = 64;

  // cycle of every completion response, and the spans of every burst
  longint unsigned entry_cycles[$];
  longint unsigned entries_seen;
  longint unsigned read_lo[$];
  longint unsigned read_hi[$];
  longint unsigned write_lo[$];
  longint unsigned write_hi[$];

  initial entries_seen = 0;

  always @(posedge clk) begin
    if (cpl_b_count != entries_seen) begin
      entries_seen = cpl_b_count;
      entry_cycles.push_back(cycle);
    end
  end

  always @(negedge clk) begin : irc_burst_monitor
    if (rst_n && rd_req.ar_valid && rd_rsp.ar_ready) begin
      read_lo.push_back(longint'(rd_req.ar.addr));
      read_hi.push_back(longint'(rd_req.ar.addr) +
                        (longint'(rd_req.ar.len) + 1) * longint'(RdDataWidth / 8));
    end
    if (rst_n && wr_req.aw_valid && wr_rsp.aw_ready) begin
      write_lo.push_back(longint'(wr_req.aw.addr));
      write_hi.push_back(longint'(wr_req.aw.addr) +
                         (longint'(wr_req.aw.len) + 1) * longint'(WrDataWidth / 8));
    end
  end

  function automatic bit read_meets(longint unsigned from, longint unsigned to);
    foreach (read_lo[i]) if (read_lo[i] < to && read_hi[i] > from) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit write_meets(longint unsigned from, longint unsigned to);
    foreach (write_lo[i]) if (write_lo[i] < to && write_hi[i] > from) return 1'b1;
    return 1'b0;
  endfunction

  function automatic lup_job_desc make_irc_job(int users, int interferers, int symbols,
                                               int stride, int nsc, int mode,
                                               input int qm[MaxUsers]);
    lup_job_desc desc = make_job(users, symbols, stride, nsc, mode, qm);
    desc.interferers = interferers;
    return desc;
  endfunction

  // a plant slot with the channel of the build's carrier
  function automatic lup_plant irc_plant(lup_job_desc desc, int salt);
    lup_plant plant = draw(desc, salt);
    if (Fr1Build) begin
      plant.spacing_hz = 30.0e3;
      plant.delay_spread_s = 100.0e-9;
    end
    return plant;
  endfunction

  task automatic check_irc_build();
    logic [31:0] value;
    u_apb.read_ok(RegBuild, value);
    expect_true(value[BuildIrc], $sformatf("BUILD 0x%08x does not take interference vectors",
                                           value));
  endtask

  // a job of a descriptor error reads no estimate or sample and writes no LLR
  function automatic void expect_untouched(lup_job_desc desc, string what);
    longint unsigned columns = longint'(desc.columns());
    longint unsigned h_bytes = longint'(desc.basepoints()) * columns * longint'(VectorBytes);
    bit touched = read_meets(desc.h_base, desc.h_base + h_bytes);
    for (int s = 0; s < desc.symbols; s++)
      touched |= read_meets(desc.y_addr(s, 0), desc.y_addr(s, desc.nsc));
    for (int u = 0; u < desc.users; u++)
      touched |= write_meets(desc.llr_base[u], desc.llr_base[u] + desc.llr_bytes(u));
    expect_true(!touched, $sformatf("%s: the job read or wrote its buffers", what));
  endfunction

  // The status that a test expects of each descriptor, against the model's own checks of the
  // bytes in the ring.
  function automatic void expect_codes(lup_sb_job jobs[$]);
    foreach (jobs[i]) begin
      int code = sb.model.desc_error(mem_cfg.mem, SqBase + longint'(jobs[i].ring_index) * DescBytes);
      int expected = jobs[i].status == JobDescError ? jobs[i].detail : 0;
      expect_true(code == expected, $sformatf(
                  "job %0d: the model's descriptor check gives 0x%02x, the test expects 0x%02x",
                  jobs[i].number, code, expected));
    end
  endfunction

  // The carrier of the build with interference vectors: FR2 with 6 users and 2 vectors in
  // either mode, FR1 with 6 and 2, the 16-layer build with 12 and 4.
  task automatic test_irc_carrier();
    int qm[MaxUsers] = '{8, 8, 8, 8, 8, 8, 8, 8};
    int users = Users > 8 ? 12 : 6;
    int interferers = Users > 8 ? 4 : 2;
    int nsc = Fr1Build ? 3276 : 792;
    longint unsigned limit = Fr1Build ? Fr1CarrierLimit : CarrierLimit;
    int mode = 0;
    lup_job_desc desc;
    lup_plant plant;
    lup_sb_job job;
    longint unsigned elapsed;
    void'($value$plusargs("mode=%d", mode));
    desc  = make_irc_job(users, interferers, 13, 5, nsc, mode, qm);
    plant = irc_plant(desc, 40);
    plant.build(desc, mem_cfg.mem);
    mem_cfg.read_latency = 200;
    mem_cfg.drop_period  = 8;

    engine_init(0);
    check_irc_build();
    submit(desc, plant, job);
    doorbell();
    drain(1);
    check_idle(job, 0);
    elapsed = first_irq_cycle - doorbell_cycle;
    $display("%s: %0d users and %0d interference vectors, %0d cycles from doorbell to completion interrupt, limit %0d",
             test_name, users, interferers, elapsed, limit);
    $display("%s: peak outstanding %0d reads, %0d writes", test_name,
             mem_cfg.peak_read_outstanding, mem_cfg.peak_write_outstanding);
    expect_true(elapsed <= limit, $sformatf("carrier took %0d cycles", elapsed));
  endtask

  // Vectors up to the build's user count, one past it, a region that fits U columns but not
  // C, an all-zero vector, and a job without vectors behind them.
  task automatic test_irc_limits();
    localparam longint unsigned Top = 64'h1 << AddrWidth;
    int qm[MaxUsers] = '{4, 6, 2, 8, 8, 2, 6, 4};
    int mid = int'(Users) / 2 - 1;
    lup_job_desc desc;
    lup_job_desc untouched[$];
    lup_plant plant;
    lup_sb_job job;
    lup_sb_job submitted[$];
    int jobs = 0;

    engine_init(0);
    check_irc_build();

    // K = Umax - U
    desc  = make_irc_job(1, int'(Users) - 1, 2, 5, 36, 0, qm);
    plant = irc_plant(desc, 41);
    plant.build(desc, mem_cfg.mem);
    submit(desc, plant, job);
    submitted.push_back(job);
    jobs++;
    desc  = make_irc_job(mid, int'(Users) - mid, 3, 15, 48, 0, qm);
    plant = irc_plant(desc, 42);
    plant.los = 1'b1;
    plant.build(desc, mem_cfg.mem);
    submit(desc, plant, job);
    submitted.push_back(job);
    jobs++;

    // U + K = Umax + 1, then no users with vectors
    desc = make_irc_job(mid, int'(Users) - mid + 1, 1, 5, 24, 0, qm);
    submit(desc, null, job, JobDescError, int'(DescUsers));
    untouched.push_back(desc);
    submitted.push_back(job);
    jobs++;
    desc = make_irc_job(int'(Users), 1, 1, 5, 24, 0, qm);
    submit(desc, null, job, JobDescError, int'(DescUsers));
    untouched.push_back(desc);
    submitted.push_back(job);
    jobs++;
    desc = make_irc_job(0, 2, 1, 5, 24, 0, qm);
    submit(desc, null, job, JobDescError, int'(DescUsers));
    untouched.push_back(desc);
    submitted.push_back(job);
    jobs++;

    // the estimates region of P x C vectors ends on the last byte below 2^48, or one past it
    desc = make_irc_job(2, 3, 1, 5, 24, 0, qm);
    desc.h_base = Top - longint'(desc.basepoints() * 2 * VectorBytes);
    submit(desc, null, job, JobDescError, int'(DescHBase));
    untouched.push_back(desc);
    submitted.push_back(job);
    jobs++;
    desc = make_irc_job(2, 3, 1, 5, 24, 0, qm);
    desc.h_base = Top - longint'(desc.basepoints() * 5 * VectorBytes);
    submit_reserved(desc, job, JobDescError, int'(DescReserved));
    untouched.push_back(desc);
    submitted.push_back(job);
    jobs++;

    // an all-zero interference vector beside one of an interferer
    // The interferer of the zeroed vector is not rejected, so its job has no bit error check.
    desc  = make_irc_job(4, 2, 2, 5, 60, 0, qm);
    plant = irc_plant(desc, 43);
    plant.zero_vector = 1;
    plant.build(desc, mem_cfg.mem);
    submit(desc, null, job);
    submitted.push_back(job);
    jobs++;

    // no vectors
    desc  = make_irc_job(3, 0, 2, 5, 36, 0, qm);
    plant = irc_plant(desc, 44);
    plant.build(desc, mem_cfg.mem);
    submit(desc, plant, job);
    submitted.push_back(job);
    jobs++;

    expect_codes(submitted);
    doorbell();
    drain(jobs);
    check_idle(job, jobs - 1);
    foreach (untouched[i]) expect_untouched(untouched[i], $sformatf("rejected job %0d", i));
  endtask

  // An interference vector equal to the channel of user 0, exact estimates and zero noise
  // variance, so that the matrix is singular and pivots are floored.
  task automatic test_irc_rank_deficient();
    int qm[MaxUsers] = '{4, 4, 2, 6, 8, 2, 4, 6};
    int users = Users > 8 ? 6 : 2;
    lup_job_desc desc = make_irc_job(users, 2, 1, 5, 24, 0, qm);
    lup_plant plant = irc_plant(desc, 45);
    lup_sb_job job;
    bit same = 1'b1;
    plant.interferer_user = 0;
    plant.noiseless = 1'b1;
    plant.perfect_estimate = 1'b1;
    plant.build(desc, mem_cfg.mem);
    expect_true(desc.noise_var == 0, "noise variance is not zero");
    for (int p = 0; p < desc.basepoints(); p++)
      for (int m = 0; m < int'(lup_dv_pkg::Antennas); m++)
        same &= mem_cfg.mem.read32(desc.h_addr(p, 0) + 4 * m) ==
            mem_cfg.mem.read32(desc.h_addr(p, users) + 4 * m);
    expect_true(same, "the interference vector differs from the estimate of user 0");
    engine_init(0);
    check_irc_build();
    submit(desc, null, job);
    expect_true(job.result.floors > 0, "the model floors no pivot, so the case is not exercised");
    doorbell();
    drain(1);
    check_idle(job, 0);
  endtask

  // Back-to-back jobs whose vector counts differ while the stride (and in the FR2 build the
  // mode, to beamspace for the job of most vectors) changes, with the writes stalled from the
  // first H read of each next job.
  task automatic test_irc_stride_backpressure();
    int qm[4][MaxUsers] = '{
        '{8, 2, 4, 6, 8, 2, 4, 6},
        '{4, 6, 8, 2, 4, 6, 8, 2},
        '{2, 8, 6, 4, 2, 8, 6, 4},
        '{6, 4, 2, 8, 8, 6, 4, 2}
    };
    int users[4] = '{6, 3, 3, 5};
    int interferers[4] = '{2, 0, 5, 1};
    int symbols[4] = '{3, 3, 2, 2};
    int stride[4] = '{5, 15, 5, 15};
    int nsc[4] = '{60, 48, 36, 72};
    lup_job_desc desc[4];
    lup_sb_job job;
    if (Users > 8) begin
      users = '{12, 9, 7, 14};
      interferers = '{4, 0, 9, 2};
    end
    mem_cfg.write_latency = 150;
    mem_cfg.drop_period   = 4;
    engine_init(0);
    check_irc_build();
    for (int j = 0; j < 4; j++) begin
      lup_plant plant;
      desc[j] = make_irc_job(users[j], interferers[j], symbols[j], stride[j], nsc[j],
                             (j == 2 && !Fr1Build) ? 1 : 0, qm[j]);
      plant = irc_plant(desc[j], 46 + j);
      plant.build(desc[j], mem_cfg.mem);
      submit(desc[j], plant, job);
    end
    doorbell();
    fork
      drain(4);
      for (int j = 1; j < 4; j++) begin
        int key = job_key(desc[j]);
        while (!first_h_read.exists(key) && sb.pending.size() > 0) @(negedge clk);
        if (!first_h_read.exists(key)) break;
        for (int burst = 0; burst < 6; burst++) begin
          mem_cfg.stall_writes = 1'b1;
          repeat (300) @(negedge clk);
          mem_cfg.stall_writes = 1'b0;
          repeat (60) @(negedge clk);
        end
      end
    join
    for (int j = 1; j < 4; j++) begin
      int key = job_key(desc[j]);
      if (!first_h_read.exists(key)) begin
        expect_true(1'b0, $sformatf("job %0d read no channel estimate", j));
        continue;
      end
      $display("%s: job %0d (%0d vectors) first H read in cycle %0d with %0d entries written",
               test_name, j, interferers[j], first_h_read[key], entries_at_h_read[key]);
      expect_true(entries_at_h_read[key] < longint'(j), $sformatf(
                  "job %0d was done before the H reads of job %0d began", j - 1, j));
    end
    check_idle(job, 3);
  endtask

  // A read error on an interference vector of the next job while it prefetches behind a job
  // of 13 symbols, then a job with another vector count.
  task automatic test_irc_read_error();
    int qm[MaxUsers] = '{6, 4, 8, 2, 4, 6, 2, 8};
    int users = Users > 8 ? 12 : 6;
    int interferers = Users > 8 ? 4 : 2;
    lup_job_desc first;
    lup_job_desc second;
    lup_job_desc third;
    lup_plant plant;
    lup_plant first_plant;
    lup_sb_job job;
    int key;

    first = make_irc_job(users, interferers, 13, 5, 72, 0, qm);
    second = make_irc_job(users, interferers, 2, 5, 48, 0, qm);
    third = make_irc_job(users - 1, interferers - 1, 2, 15, 36, 0, qm);
    key = job_key(second);
    first_plant = irc_plant(first, 50);
    first_plant.build(first, mem_cfg.mem);
    plant = irc_plant(second, 51);
    plant.build(second, mem_cfg.mem);
    mem_cfg.add_error_range(1'b0, second.h_addr(1, users + interferers - 1), VectorBytes);

    engine_init(0);
    check_irc_build();
    submit(first, first_plant, job);
    submit(second, null, job, JobReadError);
    plant = irc_plant(third, 52);
    plant.build(third, mem_cfg.mem);
    submit(third, plant, job);
    doorbell();
    drain(3);
    check_idle(job, 2);
    $display("%s: next job's first H read in cycle %0d, error beat in %0d, first entry in %0d",
             test_name, first_h_read.exists(key) ? first_h_read[key] : 0, read_error_cycle,
             entry_cycles.size() > 0 ? entry_cycles[0] : 0);
    expect_true(mem_cfg.read_errors_sent > 0, "no read error was sent");
    expect_true(read_error_cycle != 0 && entry_cycles.size() > 0 &&
                    read_error_cycle < entry_cycles[0],
                "the error did not come while the job before was running");
  endtask

  // The users check on U + K over the whole K byte (sums that wrap in 4, 5 and 8 bits), the
  // bits per symbol of the interference columns, and the LLR bases of the interference
  // columns, which are neither checked nor written.
  task automatic test_irc_desc_checks();
    int qm[MaxUsers] = '{8, 4, 6, 2, 2, 6, 4, 8};
    int wrap_users[4] = '{2, 2, 2, 1};
    int wrap_vectors[4] = '{15, 31, 255, 255};
    lup_job_desc desc;
    lup_job_desc untouched[$];
    lup_plant plant;
    lup_sb_job job;
    lup_sb_job submitted[$];
    int jobs = 0;

    engine_init(0);
    check_irc_build();

    foreach (wrap_users[i]) begin
      desc = make_irc_job(wrap_users[i], wrap_vectors[i], 1, 5, 24, 0, qm);
      submit(desc, null, job, JobDescError, int'(DescUsers));
      untouched.push_back(desc);
      submitted.push_back(job);
      jobs++;
    end

    // the users check comes before a reserved byte and an H region beyond 2^48
    desc = make_irc_job(2, 255, 1, 5, 24, 0, qm);
    submit_reserved(desc, job, JobDescError, int'(DescUsers), 64'h07);
    untouched.push_back(desc);
    submitted.push_back(job);
    jobs++;
    desc = make_irc_job(3, 14, 1, 5, 24, 0, qm);
    desc.h_base = (64'h1 << AddrWidth) - 64'h80;
    submit(desc, null, job, JobDescError, int'(DescUsers));
    untouched.push_back(desc);
    submitted.push_back(job);
    jobs++;

    // a nibble of an interference column is not zero
    desc = make_irc_job(3, 2, 1, 5, 24, 0, qm);
    desc.qm[3] = 8;
    submit(desc, null, job, JobDescError, int'(DescQm));
    untouched.push_back(desc);
    submitted.push_back(job);
    jobs++;
    desc = make_irc_job(3, 2, 1, 5, 24, 0, qm);
    desc.qm[4] = 2;
    submit(desc, null, job, JobDescError, int'(DescQm));
    untouched.push_back(desc);
    submitted.push_back(job);
    jobs++;

    // LLR bases of the interference columns on user 0's buffer and beyond 2^48
    desc  = make_irc_job(2, 2, 2, 5, 36, 0, qm);
    desc.llr_base[2] = desc.llr_base[0];
    desc.llr_base[3] = 64'hffff_ffff_ffff_ff00;
    plant = irc_plant(desc, 53);
    plant.build(desc, mem_cfg.mem);
    submit(desc, plant, job);
    submitted.push_back(job);
    jobs++;

    expect_codes(submitted);
    doorbell();
    drain(jobs);
    check_idle(job, jobs - 1);
    foreach (untouched[i]) expect_untouched(untouched[i], $sformatf("rejected job %0d", i));
  endtask

  // The model's results of the job with its interference vectors taken as users, which is
  // what a block that did not narrow back to U users would count.
  function automatic lup_ref_result as_users(lup_job_desc desc);
    lup_job_desc wide = new();
    byte unsigned raw[DescBytes];
    desc.pack(raw);
    wide.unpack(raw);
    for (int c = desc.users; c < desc.columns(); c++) wide.qm[c] = 2;
    wide.users = desc.columns();
    wide.interferers = 0;
    return sb.model.run_job(wide, mem_cfg.mem);
  endfunction

  // saturated Cholesky diagonals of the interference columns, from the estimates in memory
  // (antenna mode only, where the H frames are the vectors themselves)
  function automatic int vector_diagonal_clips(lup_job_desc desc);
    int clips = 0;
    for (int p = 0; p < desc.basepoints(); p++)
      for (int c = desc.users; c < desc.columns(); c++) begin
        longint unsigned gram = longint'(desc.noise_var);
        for (int m = 0; m < int'(lup_dv_pkg::Antennas); m++) begin
          shortint re, im;
          mem_cfg.mem.read_cplx(desc.h_addr(p, c) + 4 * m, re, im);
          gram += longint'(longint'(re) * re + longint'(im) * im);
        end
        clips += (gram + 8) >> 27 != 0;
      end
    return clips;
  endfunction

  // FFT saturations of the interference vectors' H frames
  function automatic int vector_fft_clips(lup_job_desc desc);
    int clips = 0;
    for (int p = 0; p < desc.basepoints(); p++)
      for (int c = desc.users; c < desc.columns(); c++) begin
        shortint xr[lup_dv_pkg::Antennas], xi[lup_dv_pkg::Antennas];
        shortint yr[lup_dv_pkg::Antennas], yi[lup_dv_pkg::Antennas];
        int sat;
        for (int m = 0; m < int'(lup_dv_pkg::Antennas); m++)
          mem_cfg.mem.read_cplx(desc.h_addr(p, c) + 4 * m, xr[m], xi[m]);
        sb.model.fft64(1'b1, xr, xi, yr, yi, sat);
        clips += sat;
      end
    return clips;
  endfunction

  // Statistics of the interference columns: saturated diagonals of interferers 10 dB above
  // a user, FFT saturations of a strong vector in beamspace mode, and the gated MACs and
  // equalizer saturations that the interference columns must not add. Each job must give
  // counts that differ from those of a block that got the rule wrong.
  task automatic test_irc_statistics();
    int qm[MaxUsers] = '{6, 8, 4, 2, 8, 6, 2, 4};
    int users = Users > 8 ? 6 : 2;
    lup_job_desc desc;
    lup_plant plant;
    lup_sb_job job;
    lup_ref_result wide;
    int jobs = 0;

    engine_init(0);
    check_irc_build();

    // the array's diagonals of two interferers 10 dB above a user
    desc  = make_irc_job(users, 2, 1, 5, 24, 0, qm);
    plant = irc_plant(desc, 54);
    plant.los = 1'b1;
    plant.interferer_level_db = 10.0;
    plant.build(desc, mem_cfg.mem);
    submit(desc, null, job);
    $display("%s: job %0d, %0d saturated diagonals of interference vectors", test_name, jobs,
             vector_diagonal_clips(desc));
    expect_true(vector_diagonal_clips(desc) > 0, "no diagonal of an interference vector saturates");
    jobs++;

    // an interference vector at 1/16 of its interferer's level, whose equalizer output would
    // saturate if its MACs were performed, and an all-zero one, whose inverse bias would
    desc  = make_irc_job(3, 2, 1, 5, 24, 0, qm);
    plant = irc_plant(desc, 55);
    plant.zero_vector = 1;
    plant.build(desc, mem_cfg.mem);
    for (int p = 0; p < desc.basepoints(); p++)
      for (int m = 0; m < int'(lup_dv_pkg::Antennas); m++) begin
        shortint re, im;
        mem_cfg.mem.read_cplx(desc.h_addr(p, 3) + 4 * m, re, im);
        mem_cfg.mem.write16(desc.h_addr(p, 3) + 4 * m, shortint'(re >>> 4));
        mem_cfg.mem.write16(desc.h_addr(p, 3) + 4 * m + 2, shortint'(im >>> 4));
      end
    submit(desc, null, job);
    wide = as_users(desc);
    $display("%s: job %0d, equalizer saturations %0d, %0d with the vectors as users", test_name,
             jobs, job.result.eq_saturations, wide.eq_saturations);
    $display("%s: job %0d, basepoint unit saturations %0d, %0d with the vectors as users",
             test_name, jobs, job.result.bpu_saturations, wide.bpu_saturations);
    expect_true(wide.eq_saturations > job.result.eq_saturations,
                "the equalizer would not saturate on the interference column");
    expect_true(wide.bpu_saturations > job.result.bpu_saturations,
                "the bias engine would not saturate on the interference column");
    jobs++;

    if (!Fr1Build) begin
      // every MAC of the users gated, and none of the vectors counted
      desc = make_irc_job(3, 2, 1, 5, 24, 0, qm);
      desc.thr_data = 16'hffff;
      desc.thr_matrix = 16'hffff;
      plant = irc_plant(desc, 56);
      plant.build(desc, mem_cfg.mem);
      submit(desc, null, job);
      expect_true(job.result.gated == 64 * 3 * 24,
                  $sformatf("the model gates %0d MACs, the specification %0d", job.result.gated,
                            64 * 3 * 24));
      jobs++;

      // a line-of-sight interferer 24 dB above a user in beamspace mode
      desc  = make_irc_job(2, 1, 1, 5, 24, 1, qm);
      plant = irc_plant(desc, 57);
      plant.los = 1'b1;
      plant.interferer_level_db = 24.0;
      plant.build(desc, mem_cfg.mem);
      submit(desc, null, job);
      $display("%s: job %0d, %0d FFT saturations of the interference vector", test_name, jobs,
               vector_fft_clips(desc));
      expect_true(vector_fft_clips(desc) > 0, "the FFT saturates no part of the interference vector");
      jobs++;
    end

    doorbell();
    drain(jobs);
    check_idle(job, jobs - 1);
  endtask

  // LLR unit saturations of the users beside interference vectors. The QPSK users saturate
  // their LLRs and the 256-QAM users mostly do not, and no other unit saturates, so the
  // counter holds the LLR unit's events alone. The same slot without vectors follows.
  task automatic test_irc_llr_saturations();
    int qm[MaxUsers] = '{2, 8, 2, 8, 2, 8, 2, 8};
    int users = Users > 8 ? 8 : 4;
    int interferers = Users > 8 ? 4 : 2;

    engine_init(0);
    check_irc_build();
    for (int j = 0; j < 2; j++) begin
      lup_job_desc desc = make_irc_job(users, j == 0 ? interferers : 0, 2, 5, 48, 0, qm);
      lup_plant plant = irc_plant(desc, 58);
      lup_sb_job job;
      plant.snr_db = LlrSaturationSnr;
      plant.build(desc, mem_cfg.mem);
      submit(desc, plant, job);
      for (int u = 0; u < users; u++) begin
        int rails = 0;
        foreach (job.result.llr[u][i]) rails += job.result.llr[u][i] inside {-128, 127};
        $display("%s: job %0d user %0d Q %0d, %0d of %0d model LLRs at full scale", test_name, j,
                 u, desc.qm[u], rails, job.result.llr[u].size());
      end
      expect_true(
          job.result.fft_saturations + job.result.bpu_saturations + job.result.eq_saturations == 0,
          $sformatf("job %0d: units other than the LLR unit saturate in the model", j));
      expect_true(job.result.llr_saturations > 0, $sformatf(
                  "job %0d: the model's LLR unit does not saturate", j));

      // the same job with its vectors taken as QPSK users
      if (j == 0) begin
        lup_ref_result wide = as_users(desc);
        $display("%s: job 0, LLR unit saturations %0d, %0d with the vectors as users", test_name,
                 job.result.llr_saturations, wide.llr_saturations);
        expect_true(wide.llr_saturations > job.result.llr_saturations,
                    "the interference columns would add no LLR unit saturation");
      end

      doorbell();
      drain(1);
      check_idle(job, j);
      $display("%s: job %0d (%0d vectors), %0d saturations in the entry, %0d in the model",
               test_name, j, desc.interferers, job.entry_saturations, job.result.llr_saturations);
      expect_true(job.entry_saturations == job.result.llr_saturations, $sformatf(
                  "job %0d: %0d saturations in the entry, the model's LLR unit counts %0d",
                  j,
                  job.entry_saturations,
                  job.result.llr_saturations
                  ));
    end
  endtask

  // Budgets of the 16-layer build for jobs without interference vectors, 16 users and 13
  // symbols at either stride: the carrier's sum over the job's G groups (2,000 cycles to the
  // first Y frame, G - 1 periods of 900, 13 Y frames and 800 cycles), and the period between
  // the first Y reads of groups 1 and G - 1. The 8-user builds specify no such budget.
  task automatic test_l16_k0_budget();
    int qm[MaxUsers] = '{8, 8, 8, 8, 8, 8, 8, 8};
    int strides[2] = '{5, 15};
    lup_sb_job job;

    expect_true(Users > 8, "the budgets are those of the 16-layer build");
    if (Users <= 8) return;
    mem_cfg.read_latency = 200;
    mem_cfg.drop_period  = 8;
    engine_init(0);
    foreach (strides[i]) begin
      lup_job_desc desc = make_job(int'(Users), 13, strides[i], 96, 0, qm);
      lup_plant plant = irc_plant(desc, 59 + i);
      int groups = desc.groups();
      longint unsigned limit = StartBudget + longint'(groups - 1) * PeriodBudget +
          longint'(desc.symbols) * FrameCycles + TailBudget;
      longint unsigned elapsed;
      real steady;
      plant.build(desc, mem_cfg.mem);
      watch_groups(desc);
      submit(desc, plant, job);
      doorbell();
      drain(1);
      elapsed = first_irq_cycle - doorbell_cycle;
      expect_true(y_first_read.exists(1) && y_first_read.exists(groups - 1),
                  "the Y reads of the job were not seen");
      if (!y_first_read.exists(1) || !y_first_read.exists(groups - 1)) continue;
      steady = real'(y_first_read[groups-1] - y_first_read[1]) / real'(groups - 2);
      $display(
          "%s: stride %0d, %0d groups, %0d cycles from doorbell to completion interrupt, budget %0d",
          test_name, strides[i], groups, elapsed, limit);
      $display(
          "%s: stride %0d, %.1f cycles per group between the first Y reads of groups 1 and %0d, budget %0d",
          test_name, strides[i], steady, groups - 1, PeriodBudget);
      expect_true(elapsed <= limit, $sformatf(
                  "stride %0d: %0d cycles, budget %0d", strides[i], elapsed, limit));
      expect_true(steady <= real'(PeriodBudget), $sformatf(
                  "stride %0d: period of %.1f cycles, budget %0d", strides[i], steady, PeriodBudget
                  ));
    end
    check_idle(job, 1);
  endtask
