  // tests of soft input

  localparam int unsigned BuildSoft = 5;
  localparam longint unsigned PriorRegion = 64'h5000_0000_0000;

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
