  // channel sets at their limits

  // The h_base region of D sets at its end: on the last byte below 2^48, one alignment step
  // past it, with room for one set less, and ending at 2^64, where a 64-bit end address wraps
  // to zero. The largest region of the build is taken at both strides. A region that fits
  // passes on to a later check, and the small exact fit then runs, its H segments crossing
  // 4 KB pages.
  task automatic test_cs_region_bound();
    localparam longint unsigned Top = 64'h1 << AddrWidth;
    int qm[MaxUsers] = '{4, 2, 6, 8, 2, 4, 6, 8};
    int strides[2] = '{5, 15};
    lup_sb_job jobs[$];
    lup_sb_job job;
    lup_job_desc desc;
    lup_job_desc bad[$];
    longint unsigned region;

    engine_init(0);
    check_cs_build();

    // largest region
    foreach (strides[i]) begin
      for (int fit = 0; fit < 4; fit++) begin
        desc = make_cs_job(int'(Users) / 2, 13, strides[i], 3300, 0, qm, EverySymbol);
        desc.interferers = int'(Users) - desc.users;
        region = desc.h_bytes();
        expect_true(desc.sets() == 13, $sformatf("the job has %0d sets", desc.sets()));
        case (fit)
          0: begin
            desc.h_base = Top - region;
            submit_reserved(desc, job, JobDescError, int'(DescReserved));
          end
          1: begin
            desc.h_base = Top - region + 128;
            submit(desc, null, job, JobDescError, int'(DescHBase));
          end
          2: begin
            desc.h_base = Top - region + region / 13;
            submit(desc, null, job, JobDescError, int'(DescHBase));
          end
          default: begin
            desc.h_base = 64'h0 - region;
            submit(desc, null, job, JobDescError, int'(DescHBase));
          end
        endcase
        jobs.push_back(job);
        bad.push_back(desc);
      end
    end

    // three sets of five basepoints and three columns
    desc = make_cs_job(2, 4, 15, 36, 0, qm, (1 << 1) | (1 << 3));
    desc.interferers = 1;
    region = desc.h_bytes();
    desc.h_base = Top - region + 128;
    submit(desc, null, job, JobDescError, int'(DescHBase));
    jobs.push_back(job);
    bad.push_back(desc);
    desc = make_cs_job(2, 4, 15, 36, 0, qm, (1 << 1) | (1 << 3) | (1 << 4));
    desc.interferers = 1;
    desc.h_base = Top - region;
    submit(desc, null, job, JobDescError, int'(DescSetStarts));
    jobs.push_back(job);
    bad.push_back(desc);

    // The failing jobs run alone, because their regions hold that of the exact fit.
    expect_codes(jobs);
    run_jobs(jobs.size(), job, jobs.size() - 1);
    foreach (bad[i]) cs_untouched(bad[i], $sformatf("bad descriptor %0d", i));

    desc = make_cs_job(2, 4, 15, 36, 0, qm, (1 << 1) | (1 << 3));
    desc.interferers = 1;
    desc.h_base = Top - region;
    expect_true(desc.h_base % 4096 != 0 && region > 4096,
                "the estimates of the exact fit do not cross a 4 KB page");
    cs_submit_drawn(desc, 3000, job);
    jobs.delete();
    jobs.push_back(job);
    expect_codes(jobs);
    run_jobs(1, job, int'(bad.size()));
    expect_true(read_meets(desc.h_addr(0, 0, 2), Top), "the last set's estimates were not read");
  endtask

  // Thirteen sets at stride 15 on jobs whose last group holds a single basepoint (4 and 12
  // valid lanes). The second job starts on pair 1, after the 39 group-segments of the first.
  // A one-set job of the first shape and 13 sets at stride 5 follow.
  task automatic test_cs_partial_sets();
    int qm[MaxUsers] = '{8, 4, 6, 2, 8, 4, 6, 2};
    int users = Users > 8 ? 10 : 5;
    lup_sb_job job;
    engine_init(0);
    check_cs_build();
    cs_submit_drawn(make_cs_job(users, 13, 15, 36, 0, qm, EverySymbol), 3100, job);
    cs_submit_drawn(make_cs_job(users, 13, 15, 60, 0, qm, EverySymbol), 3101, job);
    cs_submit_drawn(make_cs_job(users, 13, 15, 36, 0, qm, 0), 3102, job);
    cs_submit_drawn(make_cs_job(users, 13, 5, 36, 0, qm, EverySymbol), 3103, job);
    run_jobs(4, job, 3);
  endtask

  // The watchdog kills a job with 13 sets at stride 15 once symbol 3 of its first group is
  // written and the reads are then held, so that the matrices of later sets are built or
  // staged. After the restart two jobs of the same shape run, one in each slot, whose
  // group-segments carry the tags of the killed job's matrices.
  task automatic test_cs_wdog_restart();
    int qm[MaxUsers] = '{6, 8, 4, 2, 6, 8, 4, 2};
    int users = Users > 8 ? 8 : 4;
    lup_job_desc desc = make_cs_job(users, 13, 15, 48, 0, qm, EverySymbol);
    lup_plant plant = cs_plant(desc, 3200);
    lup_sb_job job;
    longint unsigned held_at;
    int written;
    plant.build(desc, mem_cfg.mem);
    engine_init(WdogQuiet);
    u_apb.write_ok(RegIrqEnable, 32'((1 << IrqDone) | (1 << IrqHalt) | (1 << IrqWdog)));
    check_cs_build();
    cs_aw_cycle.delete();
    cs_aw_lo.delete();
    cs_aw_hi.delete();
    cs_aw_log = 1'b1;
    submit(desc, null, job, JobTimeout);
    doorbell();

    while (chunk_write_cycle(desc, 0, 3) == 0 && !irq) @(negedge clk);
    expect_true(chunk_write_cycle(desc, 0, 3) != 0, "the job ended before it wrote symbol 3");
    mem_cfg.stall_read_data = 1'b1;
    held_at = cycle;
    while (!irq) @(negedge clk);
    cs_aw_log = 1'b0;
    written = 0;
    for (int s = 0; s < int'(desc.symbols); s++) if (chunk_write_cycle(desc, 0, s) != 0) written++;
    $display("%s: reads held from cycle %0d, watchdog in %0d, %0d of %0d symbols of group 0",
             test_name, held_at, cycle, written, desc.symbols);
    expect_true(written < int'(desc.symbols), "the first group was written whole before the kill");
    release_wdog_stall();

    // restart
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
    for (int i = 0; i < 2; i++)
      cs_submit_drawn(make_cs_job(users, 13, 15, 48, 0, qm, EverySymbol), 3201 + i, job);
    doorbell();
    drain(2);
    check_idle(job, 2, 4);
  endtask
