  // tests of soft input

  localparam int unsigned BuildSoft = 5;

  // low enough that most LLRs of the directed jobs stay below saturation
  localparam real SoftSnr = 3.0;

  // BUILD.SOFT, which the model's checks follow
  task automatic read_soft_build(output bit soft_build);
    logic [31:0] value;
    u_apb.read_ok(RegBuild, value);
    soft_build = value[BuildSoft];
    sb.model.soft_build = soft_build;
    $display("%s: BUILD 0x%08x, soft input %0d", test_name, value, soft_build);
  endtask

  // a soft-input job whose prior region lies in a region of its own
  function automatic lup_job_desc make_soft_job(int users, int symbols, int stride, int nsc,
                                                input int qm[MaxUsers]);
    lup_job_desc desc = make_job(users, symbols, stride, nsc, 0, qm);
    desc.options = OptionSoftInput;
    desc.prior_base = PriorRegion + longint'(jobs_built) * JobStride;
    return desc;
  endfunction

  function automatic bit soft_on();
    return sb.model.soft_build;
  endfunction

  // a plant slot with the numerology of the build and priors at mutual information `info`
  function automatic lup_plant soft_plant(lup_job_desc desc, int salt, real info);
    lup_plant plant = draw(desc, salt);
    if (Fr1Build) begin
      plant.spacing_hz = 30.0e3;
      plant.delay_spread_s = 100.0e-9;
    end
    plant.prior_info = info;
    plant.snr_db = SoftSnr;
    plant.est_snr_db = SoftSnr;
    return plant;
  endfunction

  function automatic void soft_slot(lup_job_desc desc, lup_plant plant);
    plant.build(desc, mem_cfg.mem);
    plant.write_priors(desc, mem_cfg.mem);
  endfunction

  // A soft-input job with the outcome the build gives it: the status asked for, or check 0x0C
  // with BUILD.SOFT = 0. The outcome is also compared with the model's own checks of the
  // descriptor and header in memory.
  task automatic soft_submit(input lup_job_desc desc, input lup_plant plant,
                             output lup_sb_job job, input int status = JobOk);
    int index = sq_tail;
    int code;
    int expected;
    if (!soft_on()) submit(desc, null, job, JobDescError, int'(DescReserved));
    else submit(desc, status == JobOk ? plant : null, job, status);
    code = sb.model.job_error(mem_cfg.mem, SqBase + longint'(index) * DescBytes);
    expected = job.status == JobDescError ? job.detail : 0;
    expect_true(code == expected, $sformatf(
                "job %0d: the model's checks give 0x%02x, the test expects 0x%02x", job.number,
                code, expected));
  endtask

  // a header with every active precision at 1.0, then one byte changed
  function automatic void soft_header(lup_job_desc desc, int offset = -1, int value = 0);
    for (int i = 0; i < int'(PriorHeaderSize); i++) mem_cfg.mem.write8(desc.prior_base + 64'(i), 0);
    for (int u = 0; u < desc.users; u++) mem_cfg.mem.write16(desc.prior_base + 64'(2 * u), 16'sd256);
    if (offset >= 0) mem_cfg.mem.write8(desc.prior_base + 64'(offset), 8'(value));
  endfunction

  // a job of a descriptor or header error reads nothing past its header and writes no LLR
  function automatic void soft_untouched(lup_job_desc desc, bit header_read, string what);
    bit touched = read_meets(desc.h_base, desc.h_base + desc.h_bytes());
    for (int s = 0; s < desc.symbols; s++)
      touched |= read_meets(desc.y_addr(s, 0), desc.y_addr(s, desc.nsc));
    for (int u = 0; u < desc.users; u++)
      touched |= write_meets(desc.llr_base[u], desc.llr_base[u] + desc.llr_bytes(u));
    touched |= read_meets(desc.prior_base + PriorHeaderSize, desc.prior_base + desc.prior_bytes());
    expect_true(!touched, $sformatf("%s: the job read or wrote its buffers", what));
    expect_true(read_meets(desc.prior_base, desc.prior_base + PriorHeaderSize) == header_read,
                $sformatf("%s: the header is %0sread", what, header_read ? "not " : ""));
  endfunction

  // Checks 0x0C, 0x0E and 0x0F, the header read and a read error on the header, each with the
  // outcome the interface specification gives for the build's BUILD.SOFT.
  task automatic test_soft_desc_checks();
    int qm[MaxUsers] = '{2, 4, 0, 0, 0, 0, 0, 0};
    lup_sb_job jobs[$];
    lup_sb_job job;
    lup_job_desc desc;
    lup_job_desc bad[$];
    bit header_read[$];
    bit soft_build;
    int option_code;
    longint unsigned region;

    engine_init(0);
    read_soft_build(soft_build);
    option_code = soft_build ? 0 : int'(DescReserved);

    // prior_base without the option
    desc = make_job(2, 1, 5, 24, 0, qm);
    desc.prior_base = 128;
    submit(desc, null, job, JobDescError, int'(DescPriorBase));
    jobs.push_back(job);
    bad.push_back(desc);
    header_read.push_back(1'b0);

    // options bit 1, with and without bit 0
    desc = make_soft_job(2, 1, 5, 24, qm);
    desc.options = 'h03;
    soft_header(desc);
    submit(desc, null, job, JobDescError, int'(DescReserved));
    jobs.push_back(job);
    bad.push_back(desc);
    header_read.push_back(1'b0);
    desc = make_job(2, 1, 5, 24, 0, qm);
    desc.options = 'h80;
    submit(desc, null, job, JobDescError, int'(DescReserved));
    jobs.push_back(job);
    bad.push_back(desc);
    header_read.push_back(1'b0);

    // a misaligned prior_base and a region past 2^48, with the option
    desc = make_soft_job(2, 1, 5, 24, qm);
    desc.prior_base += 64;
    submit(desc, null, job, JobDescError, soft_build ? int'(DescPriorBase) : option_code);
    jobs.push_back(job);
    bad.push_back(desc);
    header_read.push_back(1'b0);
    desc = make_soft_job(2, 3, 5, 24, qm);
    region = desc.prior_bytes();
    desc.prior_base = (64'h1 << AddrWidth) - region + 128;
    submit(desc, null, job, JobDescError, soft_build ? int'(DescPriorBase) : option_code);
    jobs.push_back(job);
    bad.push_back(desc);
    header_read.push_back(1'b0);

    // an earlier check before a bad prior_base and a bad header
    desc = make_soft_job(2, 1, 5, 24, qm);
    desc.stride = 7;
    desc.prior_base += 64;
    soft_header(desc, 0, 0);
    submit(desc, null, job, JobDescError, int'(DescStride));
    jobs.push_back(job);
    bad.push_back(desc);
    header_read.push_back(1'b0);

    // the header: a precision below 1.0, a precision of an inactive slot, a reserved byte
    for (int i = 0; i < 3; i++) begin
      int offsets[3] = '{3, 4, 2 * int'(MaxUsers) + 5};
      int values[3] = '{255, 1, 1};
      desc = make_soft_job(2, 1, 5, 24, qm);
      soft_header(desc, offsets[i], values[i]);
      if (i == 0) mem_cfg.mem.write16(desc.prior_base + 2, 16'sd255);
      submit(desc, null, job, JobDescError, soft_build ? int'(DescPriorHdr) : option_code);
      jobs.push_back(job);
      bad.push_back(desc);
      header_read.push_back(soft_build);
    end

    // a read error on the header kills its job alone; nothing is read with BUILD.SOFT = 0
    desc = make_soft_job(2, 1, 5, 24, qm);
    soft_header(desc);
    mem_cfg.add_error_range(1'b0, desc.prior_base, PriorHeaderSize, RespSlverr, 1);
    submit(desc, null, job, soft_build ? JobReadError : JobDescError, option_code);
    jobs.push_back(job);
    bad.push_back(desc);
    header_read.push_back(soft_build);

    // the engine goes on with a job without the option
    desc = make_job(2, 1, 5, 24, 0, qm);
    submit_drawn(desc, 4100, job);
    foreach (jobs[i]) begin
      int expected = (jobs[i].status == JobDescError) ? jobs[i].detail : 0;
      int code = sb.model.job_error(mem_cfg.mem, SqBase + longint'(jobs[i].ring_index) * DescBytes);
      if (jobs[i].status == JobReadError) expected = 0;
      expect_true(code == expected, $sformatf(
                  "job %0d: the model's checks give 0x%02x, the test expects 0x%02x",
                  jobs[i].number, code, expected));
    end
    run_jobs(jobs.size() + 1, job, jobs.size());
    foreach (bad[i]) soft_untouched(bad[i], header_read[i], $sformatf("bad job %0d", i));
  endtask

  // One small soft-input job with priors at a mutual information of 0.6, and a job without the
  // option behind it. With BUILD.SOFT = 0 the option is a reserved bit.
  task automatic test_soft_small();
    int qm[MaxUsers] = '{2, 4, 6, 8, 8, 6, 4, 2};
    lup_sb_job job;
    lup_job_desc desc;
    lup_plant plant;
    bit soft_build;
    engine_init(0);
    read_soft_build(soft_build);
    desc = make_soft_job(int'(Users) > 4 ? 4 : int'(Users), 2, 5, 36, qm);
    plant = draw(desc, 4200);
    plant.prior_info = 0.6;
    plant.build(desc, mem_cfg.mem);
    plant.write_priors(desc, mem_cfg.mem);
    for (int u = 0; u < desc.users; u++)
      $display("%s: user %0d precision %0d", test_name, u, plant.precision[u]);
    if (soft_build) submit(desc, plant, job);
    else submit(desc, null, job, JobDescError, int'(DescReserved));
    desc = make_job(2, 1, 5, 24, 0, qm);
    submit_drawn(desc, 4201, job);
    run_jobs(2, job, 1);
  endtask

  // Read bursts of each kind from burst `first` of the monitor on, per group of the job.
  function automatic void report_read_bursts(lup_job_desc desc, int first);
    longint unsigned h = 0;
    longint unsigned y = 0;
    longint unsigned prior = 0;
    longint unsigned other = 0;
    real groups = real'(desc.groups());
    for (int i = first; i < read_lo.size(); i++) begin
      if (read_lo[i] >= desc.h_base && read_lo[i] < desc.h_base + desc.h_bytes()) h++;
      else if (read_lo[i] >= desc.y_base && read_lo[i] < desc.y_addr(desc.symbols, 0)) y++;
      else if (read_lo[i] >= desc.prior_base + PriorHeaderSize &&
               read_lo[i] < desc.prior_base + desc.prior_bytes())
        prior++;
      else other++;
    end
    $display("%s: read bursts per group period: %.1f (H %.1f, Y %.1f, priors %.1f), %0d others",
             test_name, real'(h + y + prior) / groups, real'(h) / groups, real'(y) / groups,
             real'(prior) / groups, other);
  endfunction

  // The carrier of the build with priors at a mutual information of 0.5: 13 symbols at stride
  // 5, one set, 8 users at 256-QAM (16 in the 16-layer build), FR2 in either mode (+mode=1).
  task automatic test_soft_carrier();
    int qm[MaxUsers] = '{8, 8, 8, 8, 8, 8, 8, 8};
    int mode = 0;
    int nsc = Fr1Build ? 3276 : 792;
    longint unsigned limit = Fr1Build ? Fr1CarrierLimit : CarrierLimit;
    lup_job_desc desc;
    lup_plant plant;
    lup_sb_job job;
    bit soft_build;
    int first_burst;
    longint unsigned elapsed;
    void'($value$plusargs("mode=%d", mode));
    desc = make_soft_job(int'(Users), 13, 5, nsc, qm);
    desc.mode = mode;
    plant = soft_plant(desc, 4300, 0.5);
    plant.snr_db = 30.0;
    plant.est_snr_db = 30.0;
    soft_slot(desc, plant);
    mem_cfg.read_latency = 200;
    mem_cfg.drop_period = 8;

    engine_init(0);
    read_soft_build(soft_build);
    soft_submit(desc, plant, job);
    first_burst = read_lo.size();
    run_jobs(1, job, 0);
    if (!soft_build) begin
      $display("%s: BUILD.SOFT is 0, the carrier is refused with 0x0C and not timed", test_name);
      soft_untouched(desc, 1'b0, "refused carrier");
      return;
    end
    elapsed = first_irq_cycle - doorbell_cycle;
    $display("%s: %0d users, %0d cycles from doorbell to completion interrupt, limit %0d",
             test_name, desc.users, elapsed, limit);
    $display("%s: peak outstanding %0d reads, %0d writes", test_name,
             mem_cfg.peak_read_outstanding, mem_cfg.peak_write_outstanding);
    report_read_bursts(desc, first_burst);
    for (int u = 0; u < desc.users; u++)
      $display("%s: user %0d precision %0d", test_name, u, plant.precision[u]);
    expect_true(elapsed <= limit, $sformatf("carrier took %0d cycles", elapsed));
  endtask

  // Job shapes with priors, back to back from reset: a partial last group at stride 15 on
  // units 1 and 2, one user, mixed Q over every user slot (beamspace in the FR2 build), priors
  // all zero, priors all saturated, and a prior block across a 4 KB page.
  task automatic test_soft_shapes();
    int qm_pair[MaxUsers] = '{8, 6, 4, 2, 0, 0, 0, 0};
    int qm_one[MaxUsers] = '{8, 0, 0, 0, 0, 0, 0, 0};
    int qm_mixed[MaxUsers] = '{2, 4, 6, 8, 8, 6, 4, 2};
    int qm_wide[MaxUsers] = '{6, 8, 4, 8, 2, 6, 8, 4};
    real infos[3] = '{0.0, 1.0, 0.5};
    lup_job_desc desc;
    lup_plant plant;
    lup_sb_job job;
    bit soft_build;
    int jobs = 0;

    engine_init(0);
    read_soft_build(soft_build);

    // The first stride-15 group-segment after reset takes pair 0, so the partial last group
    // of 8 lanes takes pair 1.
    desc = make_soft_job(4, 3, 15, 24, qm_pair);
    plant = soft_plant(desc, 4400, 0.5);
    soft_slot(desc, plant);
    soft_submit(desc, plant, job);
    jobs++;

    desc = make_soft_job(1, 2, 5, 36, qm_one);
    plant = soft_plant(desc, 4401, 0.7);
    soft_slot(desc, plant);
    soft_submit(desc, plant, job);
    jobs++;

    desc = make_soft_job(int'(Users), 2, 5, 48, qm_mixed);
    desc.mode = Fr1Build ? 0 : 1;
    plant = soft_plant(desc, 4402, 0.5);
    plant.los = 1'b1;
    soft_slot(desc, plant);
    soft_submit(desc, plant, job);
    jobs++;

    // zero priors with r = 1.0, saturated ones with r at its largest, and then priors at 0.5
    // whose first block spans a 4 KB page
    foreach (infos[i]) begin
      desc = make_soft_job(4, 2, i == 1 ? 15 : 5, 60, qm_wide);
      if (i == 2) desc.prior_base += 64'(int'(lup_pkg::PageBytes) - 3 * int'(PriorWordBytes));
      plant = soft_plant(desc, 4403 + i, infos[i]);
      soft_slot(desc, plant);
      for (int u = 0; u < desc.users; u++)
        if (i < 2)
          expect_true(plant.precision[u] == (i == 0 ? 256 : 65535), $sformatf(
                      "user %0d precision %0d with priors at %.1f", u, plant.precision[u],
                      infos[i]));
      if (i == 2)
        expect_true((desc.prior_word_addr(0, 0, 0) % lup_pkg::PageBytes) + longint'(desc.users) *
                        PriorWordBytes > lup_pkg::PageBytes, "the first prior block is within a page");
      soft_submit(desc, plant, job);
      jobs++;
    end
    run_jobs(jobs, job, jobs - 1);
  endtask

  // Priors beside the other features: interference vectors with U + K at the build's limit,
  // U at the limit with stride 15, three channel sets on a moving channel, and two users on
  // one beam with zero noise variance and priors on both.
  task automatic test_soft_limits();
    int qm[MaxUsers] = '{8, 6, 4, 2, 8, 6, 4, 2};
    int qm_pair[MaxUsers] = '{4, 4, 0, 0, 0, 0, 0, 0};
    lup_job_desc desc;
    lup_plant plant;
    lup_sb_job job;
    bit soft_build;
    int jobs = 0;

    engine_init(0);
    read_soft_build(soft_build);
    check_irc_build();
    check_cs_build();

    desc = make_soft_job(int'(Users) - 2, 2, 5, 36, qm);
    desc.interferers = 2;
    plant = soft_plant(desc, 4500, 0.5);
    soft_slot(desc, plant);
    soft_submit(desc, plant, job);
    jobs++;

    desc = make_soft_job(int'(Users), 2, 15, 48, qm);
    plant = soft_plant(desc, 4501, 0.3);
    soft_slot(desc, plant);
    soft_submit(desc, plant, job);
    jobs++;

    desc = make_soft_job(4, 6, 5, 36, qm);
    desc.set_starts = (1 << 2) | (1 << 4);
    plant = soft_plant(desc, 4502, 0.5);
    plant.doppler_hz = CsDopplerShare * plant.spacing_hz;
    soft_slot(desc, plant);
    soft_submit(desc, plant, job);
    jobs++;

    desc = make_soft_job(2, 1, 5, 24, qm_pair);
    plant = soft_plant(desc, 4503, 0.5);
    plant.same_beam_users = 1;
    plant.noiseless = 1'b1;
    plant.perfect_estimate = 1'b1;
    soft_slot(desc, plant);
    expect_true(desc.noise_var == 0, "noise variance is not zero");
    soft_submit(desc, null, job);
    if (soft_build) begin
      $display("%s: rank-deficient job, %0d pivots floored and %0d saturations in the model",
               test_name, job.result.floors, job.result.saturations);
      expect_true(job.result.floors > 0,
                  "the model floors no pivot, so the case is not exercised");
    end
    jobs++;
    run_jobs(jobs, job, jobs - 1);
  endtask

  // User 1 of the floored-column jobs takes n = 4.0 on every lane, so its SINR is at most
  // mu^2 / 4 < 1/4. A 16-QAM LLR is then at most 0.4 |t| in 1/4 nat, which is 5 for the
  // largest |t| of 4 sqrt(10) that the saturation of z allows. A mean of 2 needs a mean |t|
  // of 5, while every point of the grid has |t| of 3 or less.
  localparam int FlooredLlrMax = 5;
  localparam real FlooredLlrMean = 2.0;
  localparam int ConfidentLlr = 100;

  // one user's LLRs as the block wrote them to memory
  function automatic void read_user_llrs(lup_job_desc desc, int u, output byte llrs[]);
    llrs = new[int'(desc.llr_bytes(u))];
    foreach (llrs[i]) llrs[i] = byte'(mem_cfg.mem.read8(desc.llr_base[u] + longint'(i)));
  endfunction

  // The LLRs of one user, the block's from memory or the model's, against the plant's bits
  function automatic void check_floored_llrs(lup_job_desc desc, lup_plant plant, lup_sb_job job,
                                             int u, bit from_model);
    string label = $sformatf("job %0d at N0 %0d, %0s user %0d", job.number, desc.noise_var,
                             from_model ? "model" : "block", u);
    int count = int'(desc.llr_bytes(u));
    int confident = 0;
    int wrong = 0;
    int largest = 0;
    real mean = 0.0;
    byte block_llrs[];
    if (!from_model) read_user_llrs(desc, u, block_llrs);
    for (int i = 0; i < count; i++) begin
      byte llr = from_model ? job.result.llr[u][i] : block_llrs[i];
      int magnitude = (llr < 0) ? -int'(llr) : int'(llr);
      mean += real'(magnitude);
      if (magnitude > largest) largest = magnitude;
      if (magnitude >= ConfidentLlr) begin
        confident++;
        if ((llr > 0) == (plant.bits[u][i] != 0)) wrong++;
      end
    end
    mean /= real'(count);
    $display("%s: %s: mean |LLR| %.2f, largest %0d, %0d of %0d at %0d or more, %0d wrong",
             test_name, label, mean, largest, confident, count, ConfidentLlr, wrong);
    expect_true(wrong == 0, $sformatf("%s: %0d LLRs of %0d or more have the wrong sign", label,
                                      wrong, ConfidentLlr));
    if (u == 1) begin
      expect_true(mean <= FlooredLlrMean, $sformatf("%s: mean |LLR| %.2f above %.1f", label,
                                                    mean, FlooredLlrMean));
      expect_true(largest <= FlooredLlrMax, $sformatf("%s: an LLR of %0d above %0d", label,
                                                      largest, FlooredLlrMax));
    end
  endfunction

  // The priors toward the sent bit must have the mean and spread that the test asks for. With
  // 192 draws a user, 2 is over three standard errors of either.
  function automatic void check_floored_priors(lup_job_desc desc, lup_plant plant);
    for (int u = 0; u < desc.users; u++) begin
      real sum = 0.0;
      real squares = 0.0;
      real mean, deviation;
      int count = plant.prior[u].size();
      foreach (plant.prior[u][i]) begin
        real toward = real'(plant.prior[u][i]);
        if (plant.bits[u][i] != 0) toward = -toward;
        sum += toward;
        squares += toward * toward;
      end
      mean = sum / real'(count);
      deviation = $sqrt(squares / real'(count) - mean * mean);
      $display("%s: user %0d priors toward the sent bit: mean %.2f, deviation %.2f", test_name, u,
               mean, deviation);
      expect_true(mean > 6.0 && mean < 10.0 && deviation > 6.0 && deviation < 10.0, $sformatf(
                  "user %0d: priors of mean %.2f and deviation %.2f, not 8 and 8", u, mean,
                  deviation));
    end
  endfunction

  function automatic void check_floored_job(lup_job_desc desc, lup_plant plant, lup_sb_job job);
    int matrices = desc.sets() * desc.basepoints();
    expect_true(job.entry_floors == longint'(matrices), $sformatf(
                "job %0d: %0d floored pivots, expected %0d, one for each matrix", job.number,
                job.entry_floors, matrices));
    for (int u = 0; u < desc.users; u++) begin
      check_floored_llrs(desc, plant, job, u, 1'b1);
      check_floored_llrs(desc, plant, job, u, 1'b0);
    end
  endfunction

  // Two users on one beam with exact estimates, data at 30 dB and priors on both, the same
  // slot at a noise variance of zero and of 256. User 1's own pivot is floored at every
  // basepoint.
  task automatic test_soft_floored();
    int qm[MaxUsers] = '{4, 4, 0, 0, 0, 0, 0, 0};
    int unsigned noise_vars[2] = '{0, 256};
    lup_job_desc desc[2];
    lup_plant plant[2];
    lup_sb_job job[2];
    bit soft_build;

    engine_init(0);
    read_soft_build(soft_build);
    foreach (desc[j]) begin
      desc[j] = make_soft_job(2, 1, 5, 48, qm);

      // priors with a mean of 8 and a standard deviation of 8 toward the sent bit
      plant[j] = soft_plant(desc[j], 4550, lup_plant::mutual_info(2.0));
      plant[j].snr_db = 30.0;
      plant[j].same_beam_users = 1;
      plant[j].perfect_estimate = 1'b1;
      soft_slot(desc[j], plant[j]);
      check_floored_priors(desc[j], plant[j]);

      // the plant's own noise variance and precisions are replaced before the submission
      desc[j].noise_var = noise_vars[j];
      for (int u = 0; u < desc[j].users; u++) begin
        plant[j].precision[u] = 256;
        mem_cfg.mem.write16(desc[j].prior_base + 64'(2 * u), 16'sd256);
      end
      soft_submit(desc[j], null, job[j]);
    end
    run_jobs(2, job[1], 1);
    if (!soft_build) begin
      $display("%s: BUILD.SOFT is 0, the jobs are refused with 0x0C", test_name);
      foreach (desc[j]) soft_untouched(desc[j], 1'b0, $sformatf("refused job %0d", j));
      return;
    end
    foreach (job[j]) check_floored_job(desc[j], plant[j], job[j]);
  endtask

  // A read error on a prior block of the last group while the next job prefetches, a read
  // error on a header, and a job without the option after them.
  task automatic test_soft_errors();
    int qm[MaxUsers] = '{6, 4, 8, 2, 4, 6, 2, 8};
    int users = Users > 8 ? int'(Users) : 2;
    lup_job_desc first;
    lup_job_desc second;
    lup_job_desc third;
    lup_job_desc fourth;
    lup_plant plant;
    lup_sb_job job;
    bit soft_build;
    int key;

    first = make_soft_job(users, 13, 5, 72, qm);
    plant = soft_plant(first, 4600, 0.5);
    soft_slot(first, plant);
    mem_cfg.add_error_range(1'b0, first.prior_word_addr(0, 6, first.groups() - 1),
                            longint'(users) * PriorWordBytes);
    second = make_soft_job(users, 2, 15, 36, qm);
    plant = soft_plant(second, 4601, 0.5);
    soft_slot(second, plant);
    key = job_key(second);

    engine_init(0);
    read_soft_build(soft_build);
    soft_submit(first, null, job, JobReadError);
    soft_submit(second, plant, job);

    third = make_soft_job(users, 2, 5, 36, qm);
    plant = soft_plant(third, 4602, 0.5);
    soft_slot(third, plant);
    mem_cfg.add_error_range(1'b0, third.prior_base, PriorHeaderSize, RespSlverr, 1);
    soft_submit(third, null, job, JobReadError);

    fourth = make_job(2, 2, 5, 36, 0, qm);
    submit_drawn(fourth, 4603, job);
    run_jobs(4, job, 3);
    soft_untouched(third, soft_build, "job of the header read error");
    if (!soft_build) begin
      soft_untouched(first, 1'b0, "refused job");
      soft_untouched(second, 1'b0, "refused job");
      return;
    end
    $display("%s: next job's first H read in cycle %0d, first error beat in %0d", test_name,
             first_h_read.exists(key) ? first_h_read[key] : 0, read_error_cycle);
    expect_true(mem_cfg.read_errors_sent >= 2, $sformatf(
                "%0d read errors were sent for two", mem_cfg.read_errors_sent));
    expect_true(read_error_cycle != 0 && first_h_read.exists(key) &&
                first_h_read[key] < read_error_cycle,
                "the error came before the next job's H read");
  endtask

  // An abort and a watchdog kill, each while the prior blocks of a job are read, and a
  // restart with priors after each.
  task automatic test_soft_abort_wdog();
    int qm[MaxUsers] = '{8, 8, 6, 4, 8, 8, 6, 4};
    int users = Users > 8 ? 8 : 2;
    lup_job_desc desc;
    lup_plant plant;
    lup_sb_job job;
    logic [31:0] value;
    bit soft_build;

    desc = make_soft_job(users, 13, 5, 96, qm);
    plant = soft_plant(desc, 4700, 0.5);
    soft_slot(desc, plant);
    watch_lo = desc.prior_base + PriorHeaderSize;
    watch_hi = desc.prior_base + desc.prior_bytes();
    watch_ar_cycle = 0;
    engine_init(0);
    read_soft_build(soft_build);
    soft_submit(desc, null, job, JobAborted);
    doorbell();
    if (!soft_build) begin
      $display("%s: BUILD.SOFT is 0, the jobs are refused and nothing is aborted", test_name);
      drain(1);
      desc = make_soft_job(users, 2, 5, 36, qm);
      soft_submit(desc, null, job);
      doorbell();
      drain(1);
      check_idle(job, 1);
      return;
    end

    // abort half a read latency after the first prior burst
    while (watch_ar_cycle == 0 && !irq) @(negedge clk);
    expect_true(watch_ar_cycle != 0, "the job ended before it read a prior block");
    while (cycle < watch_ar_cycle + longint'(mem_cfg.read_latency) / 2 && !irq) @(negedge clk);
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlAbort));
    drain(1);
    reg_check(RegHaltCause, 32'd1, 32'hff, "HALT_CAUSE after abort");
    u_apb.read_ok(RegStatus, value);
    expect_true(!value[CtrlEnable] && value[StatusHalted] && !value[StatusBusy], $sformatf(
                "STATUS 0x%08x after abort", value));

    // the watchdog expires on held reads of prior blocks
    u_apb.write_ok(RegWdogLimit, WdogQuiet);
    u_apb.write_ok(RegIrqEnable, 32'((1 << IrqDone) | (1 << IrqHalt) | (1 << IrqWdog)));
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
    desc = make_soft_job(users, 4, 5, 96, qm);
    plant = soft_plant(desc, 4701, 0.5);
    soft_slot(desc, plant);
    watch_lo = desc.prior_base + PriorHeaderSize;
    watch_hi = desc.prior_base + desc.prior_bytes();
    watch_ar_cycle = 0;
    soft_submit(desc, null, job, JobTimeout);
    doorbell();
    while (watch_ar_cycle == 0 && !irq) @(negedge clk);
    expect_true(watch_ar_cycle != 0, "the job ended before it read a prior block");
    mem_cfg.stall_read_data = 1'b1;
    while (!irq) @(negedge clk);
    release_wdog_stall();

    // priors again after the restart
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
    desc = make_soft_job(users, 3, 15, 48, qm);
    plant = soft_plant(desc, 4702, 0.5);
    soft_slot(desc, plant);
    soft_submit(desc, plant, job);
    doorbell();
    drain(1);
    check_idle(job, 2, 4);
  endtask

  // Soft-input and plain jobs back to back in both orders under write backpressure, then a
  // reset of block and memory while a job runs and the next job's header read is open.
  task automatic test_soft_traffic();
    int qm[4][MaxUsers] = '{
        '{8, 2, 4, 6, 8, 2, 4, 6},
        '{4, 6, 8, 2, 4, 6, 8, 2},
        '{2, 8, 6, 4, 2, 8, 6, 4},
        '{6, 4, 2, 8, 8, 6, 4, 2}
    };
    bit with_priors[5] = '{1'b1, 1'b0, 1'b1, 1'b1, 1'b0};
    int users[5] = '{4, 3, 5, 2, 4};
    int symbols[5] = '{3, 3, 2, 2, 2};
    int stride[5] = '{5, 15, 5, 15, 5};
    int nsc[5] = '{60, 48, 36, 72, 36};
    lup_job_desc desc[5];
    lup_job_desc first;
    lup_job_desc second;
    lup_plant plant;
    lup_sb_job job;
    logic [31:0] value;
    longint unsigned reads;
    longint unsigned writes;
    bit soft_build;

    if (Users > 8) users = '{12, 8, 16, 7, 10};
    mem_cfg.write_latency = 150;
    mem_cfg.drop_period = 4;
    engine_init(0);
    read_soft_build(soft_build);
    for (int j = 0; j < 5; j++) begin
      int mode = (j == 2 && !Fr1Build) ? 1 : 0;
      if (with_priors[j]) begin
        desc[j] = make_soft_job(users[j], symbols[j], stride[j], nsc[j], qm[j%4]);
        desc[j].mode = mode;
        plant = soft_plant(desc[j], 4800 + j, j == 3 ? 0.9 : 0.5);
        soft_slot(desc[j], plant);
        soft_submit(desc[j], plant, job);
      end else begin
        // With up to 10 users at 256-QAM a plain slot can hold a bit error or two, so its hard
        // decisions are not held to the plant's bits.
        desc[j] = make_job(users[j], symbols[j], stride[j], nsc[j], mode, qm[j%4]);
        plant = draw(desc[j], 4800 + j);
        plant.build(desc[j], mem_cfg.mem);
        submit(desc[j], null, job);
      end
    end
    doorbell();
    fork
      drain(5);
      for (int j = 1; j < 5; j++) begin
        int key = job_key(desc[j]);
        while (!first_h_read.exists(key) && sb.pending.size() > 0) @(negedge clk);
        if (!first_h_read.exists(key)) break;
        for (int burst = 0; burst < 4; burst++) begin
          mem_cfg.stall_writes = 1'b1;
          repeat (300) @(negedge clk);
          mem_cfg.stall_writes = 1'b0;
          repeat (60) @(negedge clk);
        end
      end
    join
    for (int j = 1; j < 5; j++) begin
      int key = job_key(desc[j]);
      if (soft_build || !with_priors[j] && !with_priors[j-1])
        expect_true(first_h_read.exists(key) && entries_at_h_read[key] < longint'(j), $sformatf(
                    "job %0d was done before the H reads of job %0d began", j - 1, j));
    end
    check_idle(job, 4);

    // The reset comes in the first cycle after the header's burst is accepted, with the
    // first job's bursts open.
    mem_cfg.write_latency = 50;
    first = make_soft_job(3, 13, 5, 96, qm[0]);
    plant = soft_plant(first, 4810, 0.5);
    soft_slot(first, plant);
    second = make_soft_job(3, 2, 5, 36, qm[1]);
    plant = soft_plant(second, 4811, 0.5);
    soft_slot(second, plant);
    soft_submit(first, null, job, JobAborted);
    soft_submit(second, null, job, JobAborted);
    watch_lo = second.prior_base;
    watch_hi = second.prior_base + PriorHeaderSize;
    watch_ar_cycle = 0;
    doorbell();
    if (soft_build) begin
      while (watch_ar_cycle == 0 && sb.pending.size() == 2 && !irq) @(negedge clk);
      expect_true(watch_ar_cycle != 0, "the next job's header was not read");
      expect_true(u_mem.open_bursts() > 1, $sformatf(
                  "%0d bursts open at the header read", u_mem.open_bursts()));
    end else begin
      $display("%s: BUILD.SOFT is 0, so no header is read and the reset comes in traffic alone",
               test_name);
      drain(2);
      desc[0] = make_job(3, 13, 5, 96, 0, qm[0]);
      plant = draw(desc[0], 4812);
      plant.build(desc[0], mem_cfg.mem);
      submit(desc[0], null, job, JobAborted);
      reads = mem_cfg.read_bursts;
      writes = mem_cfg.write_bursts;
      doorbell();
      while (mem_cfg.read_bursts < reads + 8 || mem_cfg.write_bursts < writes + 1) @(negedge clk);
    end
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // the first access waits out the block's reset synchronizer
    u_apb.allow_wait_states = 1'b1;
    u_apb.read_ok(RegId, value);
    u_apb.allow_wait_states = 1'b0;
    expect_true(value == IdValue, $sformatf("ID reads 0x%08x after reset", value));
    forget_jobs();
    reg_check(RegSqHead, 32'h0, '1, "SQ_HEAD after reset");
    reg_check(RegCqTail, 32'h0, '1, "CQ_TAIL after reset");
    reg_check(RegLastStatus, 32'h0, '1, "LAST_STATUS after reset");

    engine_init(0);
    first = make_soft_job(3, 2, 5, 48, qm[2]);
    plant = soft_plant(first, 4813, 0.5);
    soft_slot(first, plant);
    soft_submit(first, plant, job);
    run_jobs(1, job, 0);
  endtask

  // Every LLR of one user against the plant's bits: the sign of its bit and no zero
  function automatic void check_llr_signs(lup_job_desc desc, lup_plant plant, int u);
    int count = int'(desc.llr_bytes(u));
    int wrong = 0;
    int smallest = 128;
    byte llrs[];
    read_user_llrs(desc, u, llrs);
    foreach (llrs[i]) begin
      byte llr = llrs[i];
      int magnitude = (llr < 0) ? -int'(llr) : int'(llr);
      if (magnitude < smallest) smallest = magnitude;
      if (llr == 0 || (llr > 0) == (plant.bits[u][i] != 0)) wrong++;
    end
    $display("%s: job at N0 %0d, user %0d: %0d LLRs, smallest |LLR| %0d, %0d wrong or zero",
             test_name, desc.noise_var, u, count, smallest, wrong);
    expect_true(wrong == 0, $sformatf("user %0d: %0d LLRs of %0d are zero or of the wrong sign", u,
                                      wrong, count));
  endfunction

  // Soft-input jobs with no noise, exact estimates and no floored pivot, so that the NPI of
  // every element is zero: one user alone, and users whose priors all lie at the
  // constellation points and so leave no variance. The SINR of each element is then clamped,
  // and every LLR has the sign of its bit.
  task automatic test_soft_zero_npi();
    int qm[MaxUsers] = '{4, 2, 4, 2, 2, 4, 2, 4};
    int users[2] = '{1, Users > 8 ? 8 : 4};
    real infos[2] = '{0.5, 1.0};
    lup_job_desc desc[2];
    lup_plant plant[2];
    lup_sb_job job[2];
    bit soft_build;

    engine_init(0);
    read_soft_build(soft_build);
    foreach (desc[j]) begin
      desc[j] = make_soft_job(users[j], 2, 5, 48, qm);
      plant[j] = soft_plant(desc[j], 4900 + j, infos[j]);
      plant[j].noiseless = 1'b1;
      plant[j].perfect_estimate = 1'b1;
      soft_slot(desc[j], plant[j]);
      expect_true(desc[j].noise_var == 0, $sformatf("job %0d: noise variance %0d", j,
                                                    desc[j].noise_var));
      soft_submit(desc[j], null, job[j]);
      if (soft_build)
        expect_true(job[j].result.floors == 0, $sformatf(
                    "job %0d: the model floors %0d pivots", j, job[j].result.floors));
    end
    run_jobs(2, job[1], 1);
    if (!soft_build) begin
      $display("%s: BUILD.SOFT is 0, the jobs are refused with 0x0C", test_name);
      foreach (desc[j]) soft_untouched(desc[j], 1'b0, $sformatf("refused job %0d", j));
      return;
    end
    foreach (desc[j]) for (int u = 0; u < desc[j].users; u++) check_llr_signs(desc[j], plant[j], u);
  endtask

  // Jobs of Umax users with, without and with priors, 13 symbols and three groups each, so
  // that every next job's matrices are built during the last group of the job before and
  // its first frame reaches the LLR unit while that unit still holds the last one. Its
  // first LLR write then comes within a frame period (64 cycles) of the last write before.
  task automatic test_soft_back_to_back();
    int qm[3][MaxUsers] = '{
        '{8, 4, 6, 2, 4, 8, 2, 6},
        '{2, 6, 4, 8, 6, 2, 8, 4},
        '{6, 8, 2, 4, 8, 6, 4, 2}
    };
    bit with_priors[3] = '{1'b1, 1'b0, 1'b1};
    lup_job_desc desc[3];
    lup_plant plant;
    lup_sb_job job;
    bit soft_build;

    engine_init(0);
    read_soft_build(soft_build);
    for (int j = 0; j < 3; j++) begin
      if (with_priors[j]) begin
        desc[j] = make_soft_job(int'(Users), 13, 5, 48, qm[j]);
        plant = soft_plant(desc[j], 4950 + j, 0.5);
        soft_slot(desc[j], plant);
        soft_submit(desc[j], plant, job);
      end else begin
        desc[j] = make_job(int'(Users), 13, 5, 48, 0, qm[j]);
        plant = soft_plant(desc[j], 4950 + j, 0.0);
        plant.build(desc[j], mem_cfg.mem);
        submit(desc[j], plant, job);
      end
    end
    run_jobs(3, job, 2);
    if (!soft_build) return;

    for (int j = 1; j < 3; j++) begin
      int key = job_key(desc[j]);
      int previous = job_key(desc[j-1]);
      longint unsigned last_group = last_group_read(desc[j-1]);
      $display("%s: job %0d first H read %0d, job %0d last group read from %0d, LLR writes %0d %0d",
               test_name, j, first_h_read.exists(key) ? first_h_read[key] : 0, j - 1, last_group,
               last_llr_aw.exists(previous) ? last_llr_aw[previous] : 0,
               first_llr_aw.exists(key) ? first_llr_aw[key] : 0);
      expect_true(first_h_read.exists(key) && last_group != 0 && first_h_read[key] < last_group,
                  $sformatf("job %0d was not started before the last group of job %0d", j,
                            j - 1));
      expect_true(first_llr_aw.exists(key) && last_llr_aw.exists(previous) &&
                  first_llr_aw[key] < last_llr_aw[previous] + longint'(lup_pkg::Antennas),
                  $sformatf("job %0d wrote its first LLRs a frame or more after job %0d", j,
                            j - 1));
    end
  endtask
