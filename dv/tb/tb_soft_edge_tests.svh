  // soft input at its edges

  localparam int unsigned PrecisionMax = 65535;

  typedef shortint term_block_t[lup_dv_pkg::MaxUsers][lup_dv_pkg::MaxUsers];
  typedef shortint w_rows_t[lup_pkg::Antennas][lup_dv_pkg::MaxUsers];

  // expected code of a job with the option: with BUILD.SOFT = 0 the option fails 0x0C unless an
  // earlier check fails first
  function automatic int soft_code(int code);
    if (soft_on() || (code != 0 && code < int'(DescReserved))) return code;
    return int'(DescReserved);
  endfunction

  // Every prior of user u at `magnitude` toward its bit (0 for none, negative for the wrong
  // bit), saturated at 127 and -128, and the user's precision in the header.
  function automatic void set_user_priors(lup_job_desc desc, lup_plant plant, int u, int magnitude,
                                          int unsigned precision);
    for (int s = 0; s < desc.symbols; s++) begin
      for (int k = 0; k < desc.nsc; k++) begin
        for (int q = 0; q < desc.qm[u]; q++) begin
          int index = (s * desc.nsc + k) * desc.qm[u] + q;
          int value = (plant.bits[u][index] != 0) ? -magnitude : magnitude;
          if (value > 127) value = 127;
          if (value < -128) value = -128;
          plant.prior[u][index] = byte'(value);
          mem_cfg.mem.write8(desc.prior_addr(u, s, k, q), 8'(value));
        end
      end
    end
    plant.precision[u] = precision;
    mem_cfg.mem.write16(desc.prior_base + 64'(2 * u), shortint'(precision));
  endfunction

  // The model's basepoint unit on basepoint p of set 0 of an antenna-mode job, with the job's
  // loadings. It leaves the unit columns and loadings in the model's state.
  function automatic void basepoint_terms(lup_job_desc desc, int p, output term_block_t t_re,
                                          output term_block_t t_im, output w_rows_t wr,
                                          output w_rows_t wi,
                                          output int unsigned n[lup_dv_pkg::MaxUsers]);
    w_rows_t hr;
    w_rows_t hi;
    int unsigned inv_bias[lup_dv_pkg::MaxUsers];
    int unsigned mu[lup_dv_pkg::MaxUsers];
    int unsigned precision[lup_dv_pkg::MaxUsers];
    longint loadings[lup_dv_pkg::MaxUsers];
    int sat, floors;
    foreach (hr[b, c]) begin
      hr[b][c] = 0;
      hi[b][c] = 0;
    end
    for (int c = 0; c < desc.columns(); c++)
      for (int b = 0; b < int'(lup_pkg::Antennas); b++)
        mem_cfg.mem.read_cplx(desc.h_addr(p, c) + longint'(4 * b), hr[b][c], hi[b][c]);
    sb.model.precisions(mem_cfg.mem, desc.prior_base, precision);
    sb.model.job_loadings(desc.users, desc.columns(), desc.noise_var, 1'b1, precision, loadings);
    sb.model.bpu_soft(desc.users, desc.columns(), desc.noise_var, loadings, 1'b1, hr, hi, wr, wi,
                      inv_bias, mu, t_re, t_im, n, sat, floors);
  endfunction

  // the codes a test expects, against the model's own checks of each descriptor and header
  function automatic void expect_soft_codes(lup_sb_job jobs[$]);
    foreach (jobs[i]) begin
      int expected = (jobs[i].status == JobDescError) ? jobs[i].detail : 0;
      int code = sb.model.job_error(mem_cfg.mem, SqBase + longint'(jobs[i].ring_index) * DescBytes);
      expect_true(code == expected, $sformatf(
                  "job %0d: the model's checks give 0x%02x, the test expects 0x%02x",
                  jobs[i].number, code, expected));
    end
  endfunction

  // LLR bytes of user u that differ between two jobs of the same shape
  function automatic int llr_differences(lup_job_desc a, lup_job_desc b, int u);
    byte first[];
    byte second[];
    int count = 0;
    read_user_llrs(a, u, first);
    read_user_llrs(b, u, second);
    foreach (first[i]) if (first[i] != second[i]) count++;
    return count;
  endfunction

  // Decoded users (priors at the constellation points, r = 65,535) beside users without priors
  // (r = 256), users 0 and 1 on one beam, at stride 5 with a partial last group of 4 lanes.
  // The second job repeats the slot with user 0's own priors saturated toward the wrong bits
  // and its header unchanged, so user 0's LLRs must not change while the other users' do. A
  // stride-15 job with a last group of 12 lanes and a third kind of user follows, then the same
  // mix at the largest noise variance, whose loadings saturate the Cholesky diagonal.
  task automatic test_soft_decoded_users();
    int qm[MaxUsers] = '{4, 6, 2, 8, 4, 6, 2, 8};
    int users = Users > 8 ? 8 : 4;
    lup_job_desc desc[4];
    lup_plant plant[4];
    lup_sb_job job[4];
    term_block_t t_re;
    term_block_t t_im;
    w_rows_t wr;
    w_rows_t wi;
    int unsigned n[lup_dv_pkg::MaxUsers];
    bit soft_build;
    int changed;
    int lowest_shift;

    engine_init(0);
    read_soft_build(soft_build);
    foreach (desc[j]) begin
      desc[j] = make_soft_job(users, 2, j == 2 ? 15 : 5, j == 2 ? 60 : 36, qm);
      plant[j] = soft_plant(desc[j], j == 1 ? 5000 : 5000 + j, 0.5);
      plant[j].snr_db = 15.0;
      plant[j].est_snr_db = 25.0;
      plant[j].same_beam_users = 1;
      soft_slot(desc[j], plant[j]);

      // odd users decoded, even users without priors; the stride-15 job keeps user 2's drawn
      // priors and precision
      for (int u = 0; u < users; u++) begin
        if (j == 2 && u == 2) continue;
        if (u % 2 == 1) set_user_priors(desc[j], plant[j], u, 127, PrecisionMax);
        else set_user_priors(desc[j], plant[j], u, 0, PrecisionOne);
      end
      if (j == 1) set_user_priors(desc[j], plant[j], 0, -127, PrecisionOne);
      if (j == 3) desc[j].noise_var = 32'hffff_ffff;
      soft_submit(desc[j], plant[j], job[j]);
    end

    // the cancellation carries most of user 1's symbol in user 0's estimate
    basepoint_terms(desc[0], 0, t_re, t_im, wr, wi, n);
    $display("%s: model T[0][1] at basepoint 0 is (%0d, %0d) in 2^-12", test_name, t_re[0][1],
             t_im[0][1]);
    expect_true(t_re[0][1] > 2048 || t_re[0][1] < -2048,
                "user 1 leaves less than half its symbol in user 0's estimate");

    // at the largest noise variance the decoded columns' shifts are negative and their forward
    // initial values saturate
    basepoint_terms(desc[3], 0, t_re, t_im, wr, wi, n);
    lowest_shift = 0;
    for (int c = 0; c < users; c++)
      if (sb.model.last_unit_shift[c] < lowest_shift) lowest_shift = sb.model.last_unit_shift[c];
    $display("%s: largest noise variance: loading of column 1 %0d, unit shift %0d, %0d saturations",
             test_name, sb.model.last_lambda[1], sb.model.last_unit_shift[1],
             sb.model.last_matrix_sat);
    expect_true(lowest_shift < 0 && sb.model.last_matrix_sat > 0,
                "the largest noise variance gives no negative unit shift or no saturation");

    run_jobs(4, job[3], 3);
    if (!soft_build) begin
      $display("%s: BUILD.SOFT is 0, the jobs are refused with 0x0C", test_name);
      foreach (desc[j]) soft_untouched(desc[j], 1'b0, $sformatf("refused job %0d", j));
      return;
    end

    // extrinsic LLRs: user 0's own priors never reach its own LLRs
    changed = llr_differences(desc[0], desc[1], 0);
    $display("%s: user 0 LLRs changed by its own priors: %0d of %0d", test_name, changed,
             desc[0].llr_bytes(0));
    expect_true(changed == 0, $sformatf("%0d LLRs of user 0 follow its own priors", changed));
    changed = 0;
    for (int u = 1; u < users; u++) changed += llr_differences(desc[0], desc[1], u);
    $display("%s: other users' LLRs changed by user 0's priors: %0d", test_name, changed);
    expect_true(changed > 0, "user 0's priors change no other user's LLRs");
  endtask

  // Abort, then a watchdog expiry, while a job's header beat is held. An abort kills the job
  // whether its header would pass or fail check 0x0F, the header read runs to its beat, and
  // SQ_HEAD stays past the job. The watchdog leaves the engine hung until the beat arrives.
  task automatic test_soft_header_kill();
    int qm[MaxUsers] = '{6, 2, 8, 4, 6, 2, 8, 4};
    lup_job_desc desc;
    lup_plant plant;
    lup_sb_job job;
    logic [31:0] value;
    bit soft_build;
    int index;
    longint unsigned entries;

    engine_init(0);
    read_soft_build(soft_build);
    if (!soft_build) begin
      $display("%s: BUILD.SOFT is 0, no header is read and nothing can be held", test_name);
      desc = make_soft_job(2, 2, 5, 36, qm);
      soft_header(desc);
      soft_submit(desc, null, job);
      run_jobs(1, job, 0);
      soft_untouched(desc, 1'b0, "refused job");
      return;
    end

    for (int i = 0; i < 2; i++) begin
      desc = make_soft_job(2, 2, 5, 36, qm);
      plant = soft_plant(desc, 5100 + i, 0.5);
      soft_slot(desc, plant);
      index = sq_tail;
      if (i == 1) mem_cfg.mem.write16(desc.prior_base + 2, 16'sd255);
      submit(desc, null, job, JobAborted);
      expect_true(sb.model.job_error(mem_cfg.mem, SqBase + longint'(index) * DescBytes) ==
                  (i == 1 ? int'(DescPriorHdr) : 0), $sformatf(
                  "job %0d: the model's checks of the held header", i));
      watch_lo = desc.prior_base;
      watch_hi = desc.prior_base + PriorHeaderSize;
      watch_ar_cycle = 0;
      entries = cpl_b_count;
      doorbell();
      while (watch_ar_cycle == 0 && !irq) @(negedge clk);
      mem_cfg.stall_read_data = 1'b1;
      expect_true(watch_ar_cycle != 0, $sformatf("job %0d: the header was not read", i));
      repeat (40) @(negedge clk);
      u_apb.write_ok(RegCtrl, 32'(1 << CtrlAbort));
      repeat (100) @(negedge clk);
      reg_check(RegSqHead, 32'((index + 1) & RingMask), 32'h3f, "SQ_HEAD with the header held");
      u_apb.read_ok(RegStatus, value);
      expect_true(!value[StatusHalted] && cpl_b_count == entries, $sformatf(
                  "job %0d: STATUS 0x%08x, the engine halted before the header beat", i, value));
      mem_cfg.stall_read_data = 1'b0;
      drain(1);
      reg_check(RegHaltCause, 32'd1, 32'hff, "HALT_CAUSE after an abort at the header");
      u_apb.read_ok(RegStatus, value);
      expect_true(!value[CtrlEnable] && value[StatusHalted] && !value[StatusBusy], $sformatf(
                  "STATUS 0x%08x after an abort at the header", value));
      soft_untouched(desc, 1'b1, $sformatf("job %0d aborted at its header", i));
      u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
    end

    // the watchdog expires while the header beat is held
    u_apb.write_ok(RegWdogLimit, WdogQuiet);
    u_apb.write_ok(RegIrqEnable, 32'((1 << IrqDone) | (1 << IrqHalt) | (1 << IrqWdog)));
    desc = make_soft_job(2, 2, 5, 36, qm);
    plant = soft_plant(desc, 5102, 0.5);
    soft_slot(desc, plant);
    index = sq_tail;
    submit(desc, null, job, JobTimeout);
    watch_lo = desc.prior_base;
    watch_hi = desc.prior_base + PriorHeaderSize;
    watch_ar_cycle = 0;
    entries = cpl_b_count;
    doorbell();
    while (watch_ar_cycle == 0 && !irq) @(negedge clk);
    mem_cfg.stall_read_data = 1'b1;
    expect_true(watch_ar_cycle != 0, "the watchdog job's header was not read");
    while (!irq) @(negedge clk);
    repeat (2 * WdogQuiet) @(negedge clk);
    u_apb.read_ok(RegStatus, value);
    expect_true(value[StatusHung] && !value[StatusHalted] && cpl_b_count == entries, $sformatf(
                "STATUS 0x%08x, the engine left its hung state before the header beat", value));
    reg_check(RegSqHead, 32'((index + 1) & RingMask), 32'h3f, "SQ_HEAD with the header held");
    release_wdog_stall();
    soft_untouched(desc, 1'b1, "job timed out at its header");

    // priors again after the restart
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
    desc = make_soft_job(2, 2, 15, 36, qm);
    plant = soft_plant(desc, 5103, 0.5);
    soft_slot(desc, plant);
    soft_submit(desc, plant, job);
    doorbell();
    drain(1);
    check_idle(job, 3, 4);
  endtask

  // Checks 0x0E and 0x0F at their edges: the largest prior region on the last byte below 2^48
  // and one step past it, a region whose end in 128-byte units carries into bit 24, a top byte
  // of prior_base without the option, the smaller code beside a bad prior_base, a precision in
  // the slot of an interference vector, the last active slot's precision and the last header
  // byte. Two small jobs run with their regions at the carry and at the top.
  task automatic test_soft_check_edges();
    localparam longint unsigned Top = 64'h1 << AddrWidth;
    localparam longint unsigned CarryStep = 64'h1 << 31;
    int qm[MaxUsers] = '{8, 2, 6, 4, 8, 2, 6, 4};
    lup_sb_job jobs[$];
    lup_sb_job job;
    lup_job_desc desc;
    lup_job_desc checked[$];
    bit header_read[$];
    lup_plant plant;
    bit soft_build;
    longint unsigned region;

    engine_init(0);
    read_soft_build(soft_build);
    check_irc_build();
    check_cs_build();

    // the largest region: on the last byte, whose failing header shows it passed 0x0E, and
    // one step past it
    for (int fit = 0; fit < 2; fit++) begin
      desc = make_soft_job(int'(Users), 13, 5, 3300, qm);
      region = desc.prior_bytes();
      desc.prior_base = Top - region + 128 * longint'(fit);
      if (fit == 0) soft_header(desc, int'(PriorHeaderSize) - 1, 1);
      submit(desc, null, job, JobDescError,
             soft_code(fit == 0 ? int'(DescPriorHdr) : int'(DescPriorBase)));
      jobs.push_back(job);
      checked.push_back(desc);
      header_read.push_back(soft_build && fit == 0);
    end

    // prior_base with its top byte alone set, without the option
    desc = make_job(2, 1, 5, 24, 0, qm);
    desc.prior_base = 64'h1 << (AddrWidth - 1);
    submit(desc, null, job, JobDescError, int'(DescPriorBase));
    jobs.push_back(job);
    checked.push_back(desc);
    header_read.push_back(1'b0);

    // a smaller failing code beside a misaligned or overlong prior region
    desc = make_soft_job(2, 4, 5, 24, qm);
    desc.set_starts = 1 << 4;
    desc.prior_base += 64;
    submit(desc, null, job, JobDescError, soft_code(int'(DescSetStarts)));
    jobs.push_back(job);
    checked.push_back(desc);
    header_read.push_back(1'b0);
    desc = make_soft_job(2, 2, 5, 24, qm);
    desc.llr_base[1] = desc.llr_base[0] + 1;
    desc.prior_base = Top - 128;
    submit(desc, null, job, JobDescError, int'(DescLlrOverlap));
    jobs.push_back(job);
    checked.push_back(desc);
    header_read.push_back(1'b0);
    desc = make_soft_job(2, 1, 5, 24, qm);
    desc.prior_base += 64;
    submit_reserved(desc, job, JobDescError, int'(DescReserved));
    jobs.push_back(job);
    checked.push_back(desc);
    header_read.push_back(1'b0);

    // Interference vectors have no precision, so a header that gives the first vector's
    // column 1.0 fails. So does a precision below 1.0 in the last slot of Umax users.
    desc = make_soft_job(2, 1, 5, 24, qm);
    desc.interferers = 2;
    soft_header(desc);
    mem_cfg.mem.write16(desc.prior_base + 4, 16'sd256);
    submit(desc, null, job, JobDescError, soft_code(int'(DescPriorHdr)));
    jobs.push_back(job);
    checked.push_back(desc);
    header_read.push_back(soft_build);
    desc = make_soft_job(int'(Users), 1, 5, 24, qm);
    soft_header(desc);
    mem_cfg.mem.write16(desc.prior_base + 64'(2 * (int'(Users) - 1)), 16'sd255);
    submit(desc, null, job, JobDescError, soft_code(int'(DescPriorHdr)));
    jobs.push_back(job);
    checked.push_back(desc);
    header_read.push_back(soft_build);

    expect_soft_codes(jobs);
    run_jobs(jobs.size(), job, jobs.size() - 1);
    foreach (checked[i])
      soft_untouched(checked[i], header_read[i], $sformatf("checked job %0d", i));

    // Small jobs that run, the first with its blocks after the carry into bit 24 of the end's
    // 128-byte units and the second with its region ending on the last byte below 2^48. They
    // come after the checks above because their regions lie inside those of the refused jobs.
    jobs.delete();
    for (int i = 0; i < 2; i++) begin
      desc = make_soft_job(3, 2, 5, 36, qm);
      desc.prior_base = (i == 0) ? PriorRegion + CarryStep - PriorHeaderSize :
          Top - desc.prior_bytes();
      plant = soft_plant(desc, 5200 + i, 0.5);
      soft_slot(desc, plant);
      submit(desc, soft_build ? plant : null, job, soft_build ? JobOk : JobDescError,
             soft_code(0));
      jobs.push_back(job);
    end
    expect_soft_codes(jobs);
    run_jobs(jobs.size(), job, checked.size() + jobs.size() - 1);
  endtask

  // A channel set at every data symbol with priors: 13 symbols at stride 15 with a last group
  // of 8 lanes, in beamspace mode with gating thresholds in the FR2 build, and 7 symbols at
  // stride 5 with a last group of 4 lanes and an interference vector. Each symbol's
  // cancellation must take the T block and noise term of its own set.
  task automatic test_soft_every_symbol();
    int qm[MaxUsers] = '{8, 4, 6, 2, 2, 6, 4, 8};
    int users[2] = '{Users > 8 ? 6 : 3, Users > 8 ? 5 : 3};
    int stride[2] = '{15, 5};
    int nsc[2] = '{24, 36};
    int symbols[2] = '{13, 7};
    lup_job_desc desc[2];
    lup_plant plant[2];
    lup_sb_job job[2];
    bit soft_build;

    engine_init(0);
    read_soft_build(soft_build);
    check_cs_build();
    check_irc_build();
    foreach (desc[j]) begin
      desc[j] = make_soft_job(users[j], symbols[j], stride[j], nsc[j], qm);
      desc[j].set_starts = EverySymbol & ((1 << symbols[j]) - 1);
      if (j == 0 && !Fr1Build) begin
        desc[j].mode = 1;
        desc[j].thr_data = 32'h0100;
        desc[j].thr_matrix = 32'h0040;
      end
      if (j == 1) desc[j].interferers = 1;
      plant[j] = soft_plant(desc[j], 5300 + j, 0.5);
      plant[j].doppler_hz = CsDopplerShare * plant[j].spacing_hz;
      plant[j].los = j == 0;
      soft_slot(desc[j], plant[j]);
      expect_true(desc[j].sets() == symbols[j], $sformatf("job %0d has %0d sets", j,
                                                          desc[j].sets()));
      soft_submit(desc[j], plant[j], job[j]);
      if (soft_build && j == 0 && !Fr1Build)
        expect_true(job[j].result.gated > 0, "the thresholds gate nothing in the model");
    end
    run_jobs(2, job[1], 1);
    if (!soft_build) begin
      $display("%s: BUILD.SOFT is 0, the jobs are refused with 0x0C", test_name);
      foreach (desc[j]) soft_untouched(desc[j], 1'b0, $sformatf("refused job %0d", j));
    end
  endtask

  // Estimates of column c at every basepoint of set 0 scaled by num / den, saturated to 16 bits.
  // The received vectors keep the plant's channel.
  function automatic void scale_estimates(lup_job_desc desc, int c, int num, int den);
    for (int p = 0; p < desc.basepoints(); p++) begin
      for (int b = 0; b < int'(lup_pkg::Antennas); b++) begin
        longint unsigned addr = desc.h_addr(p, c) + longint'(4 * b);
        shortint re, im;
        longint scaled_re, scaled_im;
        mem_cfg.mem.read_cplx(addr, re, im);
        scaled_re = longint'(re) * num / den;
        scaled_im = longint'(im) * num / den;
        if (scaled_re > 32767) scaled_re = 32767;
        if (scaled_re < -32768) scaled_re = -32768;
        if (scaled_im > 32767) scaled_im = 32767;
        if (scaled_im < -32768) scaled_im = -32768;
        mem_cfg.mem.write_cplx(addr, shortint'(scaled_re), shortint'(scaled_im));
      end
    end
  endfunction

  // Elements of the basepoint lanes whose xs saturates, from the model's functions on the
  // antenna-mode job in memory.
  function automatic int basepoint_xs_saturations(lup_job_desc desc);
    term_block_t t_re;
    term_block_t t_im;
    w_rows_t wr;
    w_rows_t wi;
    int unsigned n[lup_dv_pkg::MaxUsers];
    shortint yr[lup_pkg::Antennas];
    shortint yi[lup_pkg::Antennas];
    shortint xr[lup_dv_pkg::MaxUsers];
    shortint xi[lup_dv_pkg::MaxUsers];
    shortint xh_re[lup_dv_pkg::MaxUsers];
    shortint xh_im[lup_dv_pkg::MaxUsers];
    int unsigned e[lup_dv_pkg::MaxUsers];
    int count = 0;
    int sat, gated;
    for (int g = 0; g < desc.groups(); g++) begin
      for (int i = 0; i < desc.group_basepoints(g); i++) begin
        int k = g * int'(lup_pkg::Lanes) + desc.basepoint_lane(i);
        basepoint_terms(desc, desc.basepoint_index(g, i), t_re, t_im, wr, wi, n);
        for (int s = 0; s < desc.symbols; s++) begin
          for (int b = 0; b < int'(lup_pkg::Antennas); b++)
            mem_cfg.mem.read_cplx(desc.y_addr(s, k) + longint'(4 * b), yr[b], yi[b]);
          sb.model.eq_lane(desc.users, 0, 0, yr, yi, wr, wi, xr, xi, sat, gated);
          sb.model.soft_symbols(desc, mem_cfg.mem, s, k, xh_re, xh_im, e);
          for (int u = 0; u < desc.users; u++) begin
            longint cancel_re, cancel_im, npi;
            longint xs_re, xs_im;
            int none;
            sb.model.cancel_npi(desc.users, u, t_re[u], t_im[u], n[u], xh_re, xh_im, e,
                                cancel_re, cancel_im, npi, none);
            xs_re = longint'(xr[u]) - cancel_re;
            xs_im = longint'(xi[u]) - cancel_im;
            if (xs_re > 32767 || xs_re < -32768 || xs_im > 32767 || xs_im < -32768) count++;
          end
        end
      end
    end
    return count;
  endfunction

  // Two decoded users whose priors are all wrong, on the beam of a user without priors and
  // with their estimates 12 dB above their received level, so that the cancellation pushes xs
  // past its range. The ignored prior bytes of the partial last group carry noise, which must
  // not add saturations of lanes outside the mask. At stride 5 and at stride 15.
  // The model saturates xs in most basepoint-lane elements from an estimate scale of 3 on, and
  // in almost none at 9/4, so a scale of 4 is used and a quarter of the elements is asked for.
  localparam int SaturationScale = 4;

  task automatic test_soft_cancel_saturation();
    int qm[MaxUsers] = '{8, 8, 8, 4, 2, 8, 6, 4};
    int users = 4;
    int symbols = 4;
    int stride[2] = '{5, 15};
    int nsc[2] = '{36, 60};
    lup_job_desc desc[2];
    lup_plant plant[2];
    lup_sb_job job[2];
    bit soft_build;
    int saturated[2];

    engine_init(0);
    read_soft_build(soft_build);
    foreach (desc[j]) begin
      int elements = 0;
      desc[j] = make_soft_job(users, symbols, stride[j], nsc[j], qm);
      plant[j] = soft_plant(desc[j], 5500 + j, 0.5);
      plant[j].snr_db = 20.0;
      plant[j].est_snr_db = 30.0;
      plant[j].same_beam_users = 2;
      plant[j].gain_spread_db = 0.0;
      soft_slot(desc[j], plant[j]);
      set_user_priors(desc[j], plant[j], 0, 0, PrecisionOne);
      for (int u = 1; u < 3; u++) begin
        scale_estimates(desc[j], u, SaturationScale, 1);
        set_user_priors(desc[j], plant[j], u, -127, PrecisionMax);
      end
      for (int g = 0; g < desc[j].groups(); g++)
        elements += desc[j].group_basepoints(g) * symbols * users;
      saturated[j] = basepoint_xs_saturations(desc[j]);
      $display("%s: job %0d, xs saturates in %0d of %0d elements at the basepoint lanes",
               test_name, j, saturated[j], elements);
      expect_true(4 * saturated[j] >= elements, $sformatf(
                  "job %0d: xs saturates in only %0d of %0d elements at the basepoint lanes", j,
                  saturated[j], elements));
      soft_submit(desc[j], plant[j], job[j]);
    end
    run_jobs(2, job[1], 1);
    if (!soft_build) begin
      $display("%s: BUILD.SOFT is 0, the jobs are refused with 0x0C", test_name);
      foreach (desc[j]) soft_untouched(desc[j], 1'b0, $sformatf("refused job %0d", j));
    end
  endtask

  // cycles from the R handshake of a descriptor's last beat to its outcome
  localparam longint unsigned CheckCycles = Users > 8 ? 132 : 40;

  // The cycle of the R handshake of the next read's last beat after an AR in [lo, hi), with
  // nothing else in flight on the read port.
  task automatic last_beat_after(input longint unsigned lo, input longint unsigned hi,
                                 output longint unsigned ar_cycle, output longint unsigned r_cycle);
    longint unsigned start = cycle;
    ar_cycle = 0;
    r_cycle = 0;
    while (r_cycle == 0 && cycle < start + 10 * longint'(mem_cfg.read_latency) + 1000) begin
      @(negedge clk);
      if (ar_cycle == 0 && rd_req.ar_valid && rd_rsp.ar_ready &&
          longint'(rd_req.ar.addr) >= lo && longint'(rd_req.ar.addr) < hi)
        ar_cycle = cycle;
      else if (ar_cycle != 0 && rd_rsp.r_valid && rd_req.r_ready && rd_rsp.r.last)
        r_cycle = cycle;
    end
    expect_true(r_cycle != 0, $sformatf("no read of 0x%012x came back", lo));
  endtask

  // SQ_HEAD takes the next index CheckCycles after the descriptor's last beat, with or without
  // soft input and whether the descriptor passes or fails, and only then is a header read. Each
  // kind runs alone from idle twice, read with its setup phase one cycle before and in the
  // cycle of the advance, because a read returns the value of its setup cycle. Then the
  // descriptor behind a soft-input job waits for that job's header beat.
  task automatic test_soft_check_timing();
    int qm[MaxUsers] = '{4, 8, 2, 6, 4, 8, 2, 6};
    string kinds[5] = '{"plain", "soft", "soft 0x0C", "soft 0x0E", "soft 0x0F"};
    lup_job_desc desc;
    lup_plant plant;
    lup_sb_job job;
    logic [31:0] value;
    logic slverr;
    bit soft_build;
    int jobs = 0;
    longint unsigned ar_cycle;
    longint unsigned r_cycle;
    longint unsigned header_base;
    longint unsigned header_ar;
    longint unsigned header_r;
    longint unsigned next_ar;

    mem_cfg.drop_period = 0;
    engine_init(0);
    read_soft_build(soft_build);
    foreach (kinds[kind]) begin
      for (int probe = 0; probe < 2; probe++) begin
        int head = sq_tail;
        if (kind == 0) desc = make_job(2, 1, 5, 12, 0, qm);
        else desc = make_soft_job(2, 1, 5, 12, qm);
        plant = soft_plant(desc, 5400 + 2 * kind + probe, 0.5);
        if (kind == 0) plant.build(desc, mem_cfg.mem);
        else soft_slot(desc, plant);
        case (kind)
          0: submit(desc, plant, job);
          1: soft_submit(desc, plant, job);
          2: submit_reserved(desc, job, JobDescError, int'(DescReserved));
          3: begin
            desc.prior_base += 64;
            submit(desc, null, job, JobDescError, soft_code(int'(DescPriorBase)));
          end
          default: begin
            mem_cfg.mem.write16(desc.prior_base, 16'sd200);
            submit(desc, null, job, JobDescError, soft_code(int'(DescPriorHdr)));
          end
        endcase
        jobs++;
        watch_lo = desc.prior_base;
        watch_hi = desc.prior_base + PriorHeaderSize;
        watch_ar_cycle = 0;
        doorbell();
        last_beat_after(SqBase, SqBase + RingSize * DescBytes, ar_cycle, r_cycle);
        apb_at(r_cycle + CheckCycles + longint'(probe), 1'b0, RegSqHead, 32'h0, value, slverr);
        $display("%s: %s descriptor, last beat in cycle %0d, SQ_HEAD reads %0d set up in cycle %0d",
                 test_name, kinds[kind], r_cycle, value[5:0], r_cycle + CheckCycles - 1 + probe);
        expect_true(int'(value[5:0]) == (probe == 0 ? head : sq_tail), $sformatf(
                    "%s descriptor: SQ_HEAD reads %0d %0d cycles after its last beat", kinds[kind],
                    value[5:0], CheckCycles - 1 + probe));
        drain(1);
        if (watch_ar_cycle != 0)
          $display("%s: %s descriptor, header read in cycle %0d", test_name, kinds[kind],
                   watch_ar_cycle);
        if (watch_ar_cycle != 0)
          expect_true(watch_ar_cycle >= r_cycle + CheckCycles, $sformatf(
                      "%s descriptor: header read in cycle %0d, before SQ_HEAD advanced",
                      kinds[kind], watch_ar_cycle));
        expect_true((watch_ar_cycle != 0) == (soft_build && kind >= 1 && kind != 2 && kind != 3),
                    $sformatf("%s descriptor: header read in cycle %0d", kinds[kind],
                              watch_ar_cycle));
      end
    end
    check_idle(job, jobs - 1);
    if (!soft_build) return;

    // a soft-input job and a plain one behind it
    desc = make_soft_job(2, 1, 5, 12, qm);
    plant = soft_plant(desc, 5420, 0.5);
    soft_slot(desc, plant);
    soft_submit(desc, plant, job);
    header_base = desc.prior_base;
    desc = make_job(2, 1, 5, 12, 0, qm);
    submit_drawn(desc, 5421, job);
    doorbell();
    last_beat_after(header_base, header_base + PriorHeaderSize, header_ar, header_r);
    last_beat_after(SqBase, SqBase + RingSize * DescBytes, next_ar, r_cycle);
    $display("%s: header read in cycle %0d, its beat in %0d, next descriptor read in %0d",
             test_name, header_ar, header_r, next_ar);
    expect_true(next_ar > header_r, "the next descriptor was read before the header beat");
    drain(2);
    check_idle(job, jobs + 1);
  endtask

  // A read error on a header beat and an abort around it. The error counts in the cycle after
  // the beat's R handshake r and the abort in the access cycle of its CTRL write, and a read
  // error ranks before an abort in the same cycle, so the job ends with 0x04 only when the
  // abort comes in cycle r or before. Each job aims its abort from the delay between the
  // header's AR and its beat in the job before, and the jobs go on until the aborts have
  // fallen in every cycle from r-1 to r+2, so the edge is hit wherever the beat lies.
  localparam int RaceFirst = -1;
  localparam int RaceLast = 2;
  localparam int RaceJobs = 12;

  task automatic test_soft_header_race();
    int qm[MaxUsers] = '{2, 6, 4, 8, 2, 6, 4, 8};
    lup_job_desc desc;
    lup_sb_job job;
    logic [31:0] value;
    logic slverr;
    bit soft_build;
    bit hit[int];
    int jobs = 0;
    int missing;
    longint unsigned delay = 0;
    longint unsigned access;
    longint offset;

    mem_cfg.drop_period = 0;
    mem_cfg.read_latency = 60;
    engine_init(0);
    read_soft_build(soft_build);
    if (!soft_build) begin
      $display("%s: BUILD.SOFT is 0, no header is read", test_name);
      desc = make_soft_job(2, 1, 5, 12, qm);
      soft_header(desc);
      soft_submit(desc, null, job);
      run_jobs(1, job, 0);
      return;
    end

    for (int step = RaceFirst; step <= RaceLast; step++) hit[step] = 1'b0;
    missing = RaceLast - RaceFirst + 1;
    while (missing > 0 && jobs <= RaceJobs) begin
      int aim = RaceFirst;
      while (aim < RaceLast && hit[aim]) aim++;
      desc = make_soft_job(2, 1, 5, 12, qm);
      soft_header(desc);
      mem_cfg.add_error_range(1'b0, desc.prior_base, PriorHeaderSize, RespSlverr, 1);
      submit(desc, null, job, JobReadError);
      job.allow_status(JobAborted);
      watch_lo = desc.prior_base;
      watch_hi = desc.prior_base + PriorHeaderSize;
      watch_ar_cycle = 0;
      read_error_cycle = 0;
      doorbell();
      while (watch_ar_cycle == 0 && !irq) @(negedge clk);
      expect_true(watch_ar_cycle != 0, "the header was not read");
      if (jobs == 0) begin
        drain(1);
        $display("%s: header AR in cycle %0d, error beat in %0d", test_name, watch_ar_cycle,
                 read_error_cycle);
        expect_true(job.status == JobReadError, $sformatf("status 0x%02x without an abort",
                                                          job.status));
      end else begin
        access = watch_ar_cycle + delay + longint'(aim);
        apb_at(access, 1'b1, RegCtrl, 32'(1 << CtrlAbort), value, slverr);
        drain(1);
        offset = longint'(access) - longint'(read_error_cycle);
        $display("%s: error beat in cycle %0d, abort in %0d (%0d from the beat), status 0x%02x",
                 test_name, read_error_cycle, access, offset, job.status);
        expect_true(read_error_cycle != 0, "no error beat");
        expect_true((job.status == JobAborted) == (access <= read_error_cycle), $sformatf(
                    "error beat in cycle %0d, abort in %0d: status 0x%02x", read_error_cycle,
                    access, job.status));
        reg_check(RegHaltCause, 32'd1, 32'hff, "HALT_CAUSE after the abort");
        u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
        if (hit.exists(int'(offset)) && !hit[int'(offset)]) begin
          hit[int'(offset)] = 1'b1;
          missing--;
        end
      end
      if (read_error_cycle > watch_ar_cycle) delay = read_error_cycle - watch_ar_cycle;
      jobs++;
      soft_untouched(desc, 1'b1, $sformatf("job %0d", jobs - 1));
    end
    foreach (hit[step])
      expect_true(hit[step], $sformatf("no abort in cycle r + %0d of the error beat in %0d jobs",
                                       step, jobs));

    // the engine goes on with priors
    desc = make_soft_job(2, 2, 5, 36, qm);
    begin
      lup_plant plant = soft_plant(desc, 5600, 0.5);
      soft_slot(desc, plant);
      soft_submit(desc, plant, job);
    end
    doorbell();
    drain(1);
    check_idle(job, jobs, 1);
  endtask
