  // constrained-random jobs

  localparam int unsigned RandomJobsMax = 60;
  localparam int unsigned RandomJobsMin = 12;
  localparam longint unsigned RandomBudget = 250000;
  localparam longint unsigned RandomStallLimit = 400000;
  localparam int unsigned RandomWdogMin = 3000;
  localparam longint unsigned LlrBurstBytes = 160;
  localparam longint unsigned AddrTop = 64'h1 << AddrWidth;

  // share of the jobs with priors, in percent, and the plan size from which a seed must have
  // drawn one
  localparam int RandomSoftShare = 30;
  localparam int unsigned RandomSoftJobs = 20;

  typedef enum int {
    FaultNone,
    FaultRead,
    FaultWrite,
    FaultDescRead,
    FaultCplWrite
  } random_fault_e;

  typedef struct {
    int            users;
    int            symbols;
    int            stride;
    int            mode;
    int            nsc;
    int            qm[lup_dv_pkg::MaxUsers];
    int            bad_code;
    random_fault_e fault;
    int            interferers;
    int unsigned   set_starts;
  } random_job_t;

  lup_rng          plan_rng;
  lup_rng          prior_rng;
  lup_rng          soft_rng;
  lup_rng          stall_rng;
  random_job_t     random_plan[$];
  lup_sb_job       random_jobs[$];
  lup_sb_job       sequence_job[int];
  int              jobs_mapped;

  // software's view of the engine
  int              next_job;
  int              sq_seen_head;
  int              sq_wraps;
  int              cq_wraps;
  int              cq_room;
  int unsigned     wdog_normal;
  int unsigned     wdog_written;
  int              halt_armed;
  int              halt_index;
  int              last_halt_cause;
  int              jobs_lost;
  int              jobs_completed;
  longint unsigned groups_posted;
  longint unsigned progress_cycle;
  int              reset_latency;
  bit              wide_forced;
  bit              reset_forced;
  int              wide_index;
  bit              irc_draws;
  int              irc_jobs;
  bit              cs_draws;
  int              cs_jobs;
  int              soft_jobs;
  int              soft_refused;
  int              irc_rejected;

  // injected events
  int              injected_read;
  int              injected_write;
  int              injected_desc_read;
  int              injected_cpl_write;
  int              injected_abort;
  int              injected_wdog;
  int              injected_reset;
  int              aborts_left;
  int              wdogs_left;
  int              resets_left;

  // background stalls
  bit              stalls_stop;
  bit              stall_busy;
  bit              wdog_stalling;
  int              latency_read_max;
  int              latency_write_max;

  // irq against the registers and the completion responses
  bit              random_irq_checks;
  logic      [2:0] irq_enable_now;
  bit              irq_enable_changing;
  longint unsigned irq_enable_cycle;
  longint unsigned ok_b_seen;
  longint unsigned irq_waits       [$];
  longint unsigned irq_b_checked;
  int              irq_late;

  initial begin
    random_irq_checks = 1'b0;
    irq_enable_now = '0;
    irq_enable_changing = 1'b0;
    irq_enable_cycle = 0;
    ok_b_seen = 0;
    irq_b_checked = 0;
    irq_late = 0;
  end

  // An entry written without error sets DONE three cycles after its response, and irq
  // follows one cycle later, so irq must be high four cycles after the response while DONE is
  // enabled. Responses near a change of IRQ_ENABLE are not checked.
  localparam longint unsigned IrqAfterResponse = 4;

  always @(posedge clk) begin : irq_response_check
    longint unsigned ok_b;
    if (!rst_n || !random_irq_checks) begin
      ok_b_seen = cpl_b_count - cpl_b_errors;
      irq_waits.delete();
    end else begin
      ok_b = cpl_b_count - cpl_b_errors;
      if (irq === 1'b1) begin
        irq_b_checked += longint'(irq_waits.size());
        irq_waits.delete();
      end
      while (irq_waits.size() > 0 && cycle >= irq_waits[0] + IrqAfterResponse) begin
        irq_late++;
        if (irq_late <= 3)
          expect_true(1'b0, $sformatf(
                      "completion response in cycle %0d with DONE enabled, irq low in cycle %0d",
                      irq_waits[0],
                      cycle
                      ));
        else failures++;
        void'(irq_waits.pop_front());
      end
      while (ok_b_seen < ok_b) begin
        ok_b_seen++;
        if (irq_enable_now[IrqDone] && !irq_enable_changing && cycle > irq_enable_cycle + 4)
          irq_waits.push_back(cycle);
      end
    end
  end

  function automatic int ring_distance(int from, int to);
    return (to - from + int'(RingSize)) % int'(RingSize);
  endfunction

  function automatic int draw_range(lup_rng rng, int low, int high);
    return low + int'(rng.below(32'(high - low + 1)));
  endfunction

  function automatic bit chance(lup_rng rng, int percent);
    return int'(rng.below(100)) < percent;
  endfunction

  // a job's cycles on the lane path, roughly: frames at the equalizer, or the basepoint
  // units at about 600 cycles a group when there are few symbols
  function automatic longint unsigned random_cost(random_job_t spec);
    longint unsigned groups = longint'((spec.nsc + int'(lup_dv_pkg::Lanes) - 1) / int'(lup_dv_pkg::Lanes));
    longint unsigned sets = 1;
    longint unsigned per_group;
    longint unsigned build_floor = Users > 8 ? 900 : 600;
    for (int s = 1; s < spec.symbols; s++) sets += longint'(spec.set_starts[s]);
    per_group = longint'(spec.symbols * 64) + 128 * sets;
    if (per_group < sets * build_floor) per_group = sets * build_floor;
    return groups * per_group + 1500;
  endfunction

  function automatic random_job_t random_draw_job(bit long_job, bit faults);
    random_job_t spec;
    int size = int'(plan_rng.below(100));
    int rbs;
    if (long_job) rbs = draw_range(plan_rng, 41, 275);
    else if (size < 70) rbs = draw_range(plan_rng, 1, 8);
    else rbs = draw_range(plan_rng, 9, 40);
    if (long_job && wide_forced) rbs = int'(MaxSubcarriers) / 12;
    spec.nsc = 12 * rbs;
    spec.users = draw_range(plan_rng, 1, int'(Users));
    if (long_job) begin
      spec.symbols = draw_range(plan_rng, 1, 2);
      if (spec.users > 4) spec.users = draw_range(plan_rng, 1, 4);
    end else if (rbs > 8) begin
      spec.symbols = draw_range(plan_rng, 1, 6);
    end else begin
      spec.symbols = draw_range(plan_rng, 1, 13);
    end
    spec.stride = chance(plan_rng, 50) ? 5 : 15;
    spec.mode = chance(plan_rng, Fr1Build ? 10 : 35) ? 1 : 0;
    for (int u = 0; u < int'(Users); u++)
      spec.qm[u] = u < spec.users ? 2 * draw_range(plan_rng, 1, 4) : 0;
    spec.bad_code = 0;
    if (chance(plan_rng, 5)) begin
      spec.bad_code = draw_range(plan_rng, int'(DescUsers), int'(DescReserved));
      spec.mode = 0;
      if (spec.users < 2) begin
        spec.users = 2;
        spec.qm[1] = 4;
      end
    end

    // The job of +wide_job must complete OK with its LLRs checked, so a descriptor error drawn
    // for it is dropped. The draws are still made, to keep the rest of the seed's plan.
    if (long_job && wide_forced) begin
      spec.bad_code = 0;
      if (Fr1Build) spec.mode = 0;
    end

    spec.fault = FaultNone;
    if (faults && !long_job) begin
      int pick = int'(plan_rng.below(100));
      if (pick < 7) spec.fault = FaultRead;
      else if (pick < 14) spec.fault = FaultWrite;
      else if (pick < 18) spec.fault = FaultDescRead;
      else if (pick < 22) spec.fault = FaultCplWrite;
    end

    // Interference vectors are drawn last, and only with +irc, so that the seeds drawn
    // without it keep their jobs. Half the users check failures then come from U + K.
    spec.interferers = 0;
    if (irc_draws) begin
      spec.interferers = draw_range(plan_rng, 0, int'(Users) - spec.users);
      if (spec.bad_code == int'(DescUsers) && chance(plan_rng, 50))
        spec.interferers = int'(Users) - spec.users + 1;
    end

    // Channel-set starts come after that, and only with +cs, for the same reason. A few jobs
    // put a start at or above S, which fails after every other check.
    spec.set_starts = 0;
    if (cs_draws && chance(plan_rng, 60))
      for (int s = 1; s < spec.symbols; s++) if (chance(plan_rng, 40)) spec.set_starts[s] = 1'b1;
    if (cs_draws && spec.bad_code == 0 && spec.symbols < int'(JobSymbols) &&
        !(long_job && wide_forced) && !(Fr1Build && spec.mode == 1) && chance(plan_rng, 5)) begin
      spec.set_starts[draw_range(plan_rng, spec.symbols, int'(JobSymbols) - 1)] = 1'b1;
      spec.bad_code = int'(DescSetStarts);
    end
    return spec;
  endfunction

  // The job list, drawn until the estimated cycles reach the budget. About half the seeds
  // carry one long job of 492 to 3,300 subcarriers.
  task automatic random_make_plan(bit faults, longint unsigned budget, int jobs_cap);
    longint unsigned spent = 0;
    int long_at = -1;
    int widest = 0;
    random_plan.delete();
    if (chance(plan_rng, 50)) long_at = int'(plan_rng.below(RandomJobsMin));
    if (wide_forced && long_at < 0) long_at = int'(RandomJobsMin) / 2;
    wide_index = wide_forced ? long_at : -1;
    while (random_plan.size() < RandomJobsMax) begin
      random_job_t spec = random_draw_job(random_plan.size() == long_at, faults);
      if (random_plan.size() >= RandomJobsMin && spent + random_cost(spec) > budget) break;
      spent += random_cost(spec);
      random_plan.push_back(spec);
    end
    if (jobs_cap > 0 && random_plan.size() > jobs_cap) random_plan = random_plan[0:jobs_cap-1];
    foreach (random_plan[i]) if (random_plan[i].nsc > widest) widest = random_plan[i].nsc;
    $display("%s: %0d jobs planned, the widest of %0d subcarriers, about %0d cycles of lane path",
             test_name, random_plan.size(), widest, spent);
    if (wide_forced)
      expect_true(widest == int'(MaxSubcarriers), $sformatf(
                  "the widest job has %0d subcarriers with +wide_job", widest));
  endtask

  // register access

  task automatic random_write_irq_enable(input logic [2:0] bits, input logic [3:0] strb);
    logic slverr;
    irq_enable_changing = 1'b1;
    u_apb.write(RegIrqEnable, {29'h0, bits} | (32'(soft_rng.next64()) & 32'hffff_fff8), slverr,
                strb);
    expect_true(!slverr, "PSLVERR on IRQ_ENABLE");
    if (strb[0]) irq_enable_now = bits;
    irq_enable_cycle = apb_done_cycle;
    irq_enable_changing = 1'b0;
  endtask

  // The read data may show the register as it was in the access cycle or in the setup cycle
  // before it, so irq in the access cycle or the one after must follow the value read.
  task automatic random_read_irq_status(output logic [31:0] value);
    longint unsigned access;
    logic irq_in_access;
    u_apb.read_ok(RegIrqStatus, value);
    access = apb_done_cycle;
    irq_in_access = irq_before;
    @(negedge clk);
    expect_true(value[31:3] == 0, $sformatf("IRQ_STATUS 0x%08x has reserved bits set", value));
    if (cycle == access + 1 && !irq_enable_changing)
      expect_true(
          irq_in_access === |(value[2:0] & irq_enable_now) ||
              irq === |(value[2:0] & irq_enable_now), $sformatf(
          "IRQ_STATUS 0x%08x in cycle %0d with IRQ_ENABLE 0x%0x, irq %b then %b",
          value,
          access,
          irq_enable_now,
          irq_in_access,
          irq
          ));
  endtask

  task automatic random_read_status(output logic [31:0] value);
    u_apb.read_ok(RegStatus, value);
    expect_true((value & 32'hffff_fcc0) == 0 && value[9:8] <= 2, $sformatf(
                "STATUS 0x%08x has reserved bits set or more than two slots", value));
    if (halt_armed == 0)
      expect_true(value[CtrlEnable] && (value & 32'h1c) == 0, $sformatf(
                  "STATUS 0x%08x with no halt expected", value));
  endtask

  // the head moves toward the tail and never past it
  task automatic random_read_sq_head(output int head);
    logic [31:0] value;
    u_apb.read_ok(RegSqHead, value);
    head = int'(value[5:0]);
    expect_true(value[31:6] == 0 && ring_distance(sq_seen_head, head) <=
                ring_distance(sq_seen_head, sq_tail), $sformatf(
                "SQ_HEAD 0x%08x, before %0d, SQ_TAIL %0d", value, sq_seen_head, sq_tail));
    sq_seen_head = head;
  endtask

  // the entries of the last completion written, read between two reads of LAST_SEQUENCE
  task automatic random_check_last();
    logic [31:0] first_sequence;
    logic [31:0] status;
    logic [31:0] saturations;
    logic [31:0] floors;
    logic [31:0] gated;
    logic [31:0] cookie_lo;
    logic [31:0] cookie_hi;
    logic [31:0] second_sequence;
    lup_sb_job job;
    u_apb.read_ok(RegLastSequence, first_sequence);
    u_apb.read_ok(RegLastStatus, status);
    u_apb.read_ok(RegLastSaturations, saturations);
    u_apb.read_ok(RegLastFloors, floors);
    u_apb.read_ok(RegLastGated, gated);
    u_apb.read_ok(RegLastCookieLo, cookie_lo);
    u_apb.read_ok(RegLastCookieHi, cookie_hi);
    u_apb.read_ok(RegLastSequence, second_sequence);
    if (first_sequence != second_sequence) return;
    if (!status[31]) begin
      expect_true(first_sequence == 0 && status == 0, $sformatf(
                  "LAST_STATUS 0x%08x with LAST_SEQUENCE %0d", status, first_sequence));
      return;
    end
    if (!sequence_job.exists(int'(first_sequence))) return;
    job = sequence_job[int'(first_sequence)];
    expect_true(!job.entry_lost, $sformatf(
                "last-job registers show sequence %0d, whose entry got an error response",
                first_sequence));
    expect_true(
        status == (32'h8000_0000 | 32'(job.ring_index << 16) | 32'(job.detail << 8) |
                       32'(job.status)) && {cookie_hi, cookie_lo} == job.desc.cookie &&
                saturations == 32'(job.entry_saturations) && floors == 32'(job.entry_floors) &&
                gated == 32'(job.entry_gated),
        $sformatf(
        "sequence %0d: LAST_STATUS 0x%08x cookie 0x%08x_%08x counters %0d %0d %0d, job %0d",
        first_sequence,
        status,
        cookie_hi,
        cookie_lo,
        saturations,
        floors,
        gated,
        job.number
        ));
  endtask

  // jobs whose entries have been checked, by sequence number
  function automatic void random_map_sequences();
    while (jobs_mapped < random_jobs.size() && random_jobs[jobs_mapped].entry_sequence >= 0) begin
      sequence_job[random_jobs[jobs_mapped].entry_sequence] = random_jobs[jobs_mapped];
      jobs_mapped++;
    end
  endfunction

  // engine start, with both rings placed so that they wrap within the jobs left
  task automatic random_engine_start();
    int left = random_plan.size() - next_job;
    int sq_start;
    int cq_start;
    logic [31:0] value;
    logic [31:0] build = build_value();
    reg_check(RegId, IdValue, '1, "ID");
    u_apb.read_ok(RegBuild, value);
    expect_true(value[0] == Fr1Build && value[1] == !Fr1Build && value[2] == !Fr1Build &&
                value[5] == build[5] && value[31:8] == {8'(Users), 16'h40_10}, $sformatf(
                "BUILD 0x%08x", value));
    u_apb.write_ok(RegSqBaseLo, SqBase[31:0]);
    u_apb.write_ok(RegSqBaseHi, {16'h0, SqBase[47:32]});
    u_apb.write_ok(RegCqBaseLo, CqBase[31:0]);
    u_apb.write_ok(RegCqBaseHi, {16'h0, CqBase[47:32]});
    u_apb.write_ok(RegWdogLimit, wdog_normal);
    wdog_written = wdog_normal;
    random_write_irq_enable(chance(soft_rng, 50) ? 3'b001 : 3'(soft_rng.below(8)) | 3'b001, '1);

    sq_start = int'(RingSize) - draw_range(soft_rng, 1, left > 2 ? (left / 2 < 40 ? left / 2 : 40) : 1);
    cq_start = int'(RingSize) - draw_range(soft_rng, 1, left > 2 ? (left / 2 < 40 ? left / 2 : 40) : 1);
    u_apb.write_ok(RegSqTail, 32'(sq_start));
    u_apb.write_ok(RegSqHead, 32'(sq_start));
    u_apb.write_ok(RegCqHead, 32'(cq_start));
    u_apb.write_ok(RegCqTail, 32'(cq_start));
    reg_check(RegSqHead, 32'(sq_start), '1, "SQ_HEAD placed while idle");
    reg_check(RegCqTail, 32'(cq_start), '1, "CQ_TAIL placed while idle");
    sq_tail = sq_start;
    sq_seen_head = sq_start;
    cq_head = cq_start;
    sb.cq_base = CqBase;
    sb.cq_first = cq_start - sb.jobs_submitted;
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
    reg_check(RegStatus, 32'(1 << CtrlEnable), 32'h3f, "STATUS after enable");
  endtask

  // Soft input, drawn for every job from a generator of its own once the job's other draws
  // are made, so that the jobs without the option are those the seed drew before the option
  // was added. A job that fails an earlier check keeps its code, and without BUILD.SOFT the
  // option fails check 0x0C. A read fault of a job with priors moves to its header or to a
  // prior block in two cases out of five.
  task automatic random_soft(input int index, input lup_job_desc desc, input lup_plant plant,
                             inout int status, inout int detail);
    real infos[5] = '{0.0, 0.3, 0.5, 0.8, 1.0};
    int bad = 0;
    if (index == wide_index || !chance(prior_rng, RandomSoftShare)) return;
    desc.options = OptionSoftInput;
    desc.prior_base = PriorRegion + longint'(jobs_built - 1) * JobStride +
        128 * longint'(prior_rng.below(64));
    if (chance(prior_rng, 8)) bad = chance(prior_rng, 50) ? int'(DescPriorBase) : int'(DescPriorHdr);

    if (status == JobDescError) begin
      if (!sb.model.soft_build && detail > int'(DescReserved)) detail = int'(DescReserved);
      return;
    end
    if (!sb.model.soft_build || bad != 0) begin
      if (status == JobReadError) injected_read--;
      if (status == JobWriteError) injected_write--;
      status = JobDescError;
    end

    if (!sb.model.soft_build) begin
      detail = int'(DescReserved);
      soft_refused++;
    end else if (bad == int'(DescPriorBase)) begin
      desc.prior_base += 64;
      detail = bad;
    end else if (bad == int'(DescPriorHdr)) begin
      if (chance(prior_rng, 50)) soft_header(desc, 2 * int'(prior_rng.below(desc.users)) + 1, 0);
      else
        soft_header(desc, 2 * int'(Users) + int'(prior_rng.below(128 - 2 * Users)),
                    1 + int'(prior_rng.below(255)));
      detail = bad;
    end else begin
      plant.prior_info = infos[prior_rng.below(5)];
      plant.write_priors(desc, mem_cfg.mem);
      soft_jobs++;
      if (status == JobReadError && chance(prior_rng, 40)) begin
        void'(mem_cfg.error_ranges.pop_back());
        if (chance(prior_rng, 25)) begin
          mem_cfg.add_error_range(1'b0, desc.prior_base, PriorHeaderSize, RespSlverr, 1);
        end else begin
          int symbol = int'(prior_rng.below(desc.symbols));
          int group = int'(prior_rng.below(desc.groups()));
          mem_cfg.add_error_range(1'b0, desc.prior_word_addr(0, symbol, group),
                                  longint'(desc.users) * PriorWordBytes);
        end
      end
    end
  endtask

  // posting

  task automatic random_submit(int index);
    random_job_t spec = random_plan[index];
    lup_job_desc desc = new();
    longint unsigned base = longint'(jobs_built) * JobStride;
    longint unsigned llr_at;
    lup_sb_job job;
    int status = JobOk;
    int detail = 0;
    int order[Users];
    lup_plant plant = null;
    jobs_built++;

    // geometry and addresses
    desc.users = spec.users;
    desc.symbols = spec.symbols;
    desc.stride = spec.stride;
    desc.mode = spec.mode;
    desc.nsc = spec.nsc;
    desc.qm = spec.qm;
    desc.interferers = spec.interferers;
    desc.set_starts = spec.set_starts;
    desc.h_base = HRegion + base + 128 * longint'(plan_rng.below(32));
    desc.y_base = YRegion + base + 128 * longint'(plan_rng.below(32));
    desc.y_pitch = longint'(desc.nsc * VectorBytes) + 128 * longint'(plan_rng.below(4));
    desc.cookie = plan_rng.next64();
    desc.thr_data = chance(plan_rng, 45) ? 0 :
        chance(plan_rng, 80) ? 1 + plan_rng.below(2048) : plan_rng.below(65536);
    desc.thr_matrix = chance(plan_rng, 45) ? 0 :
        chance(plan_rng, 80) ? 1 + plan_rng.below(2048) : plan_rng.below(65536);

    // unaligned LLR buffers, apart or packed in a random user order
    foreach (order[u]) order[u] = u;
    for (int u = int'(Users) - 1; u > 0; u--) begin
      int other = int'(plan_rng.below(u + 1));
      int keep = order[u];
      order[u] = order[other];
      order[other] = keep;
    end
    llr_at = LlrRegion + base + longint'(plan_rng.below(4096));
    if (chance(plan_rng, 30)) begin
      foreach (order[i]) begin
        if (order[i] >= desc.users) continue;
        desc.llr_base[order[i]] = llr_at;
        llr_at += desc.llr_bytes(order[i]) + (chance(plan_rng, 50) ? 0 : plan_rng.below(40));
      end
    end else begin
      for (int u = 0; u < desc.users; u++)
        desc.llr_base[u] = LlrRegion + base + longint'(u) * UserStride + plan_rng.below(65536);
    end

    if (spec.bad_code != 0) begin
      if (desc.users + desc.interferers <= int'(Users)) break_check(desc, spec.bad_code);
      else irc_rejected++;
      if (spec.bad_code == int'(DescLlrBase))
        desc.llr_base[1] = AddrTop - desc.llr_bytes(1) + 1 + plan_rng.below(64);
      status = JobDescError;
      detail = spec.bad_code;
    end else if (desc.mode == 1 && Fr1Build) begin
      status = JobDescError;
      detail = int'(DescMode);
    end else begin
      plant = draw(desc, 5000 + index);
      plant.los = chance(plan_rng, 50);
      plant.snr_db = real'(plan_rng.below(36));
      plant.est_snr_db = chance(plan_rng, 50) ? plant.snr_db : real'(5 + plan_rng.below(36));
      plant.perfect_estimate = chance(plan_rng, 5);
      plant.level_db = chance(plan_rng, 5) ? 20.0 : real'(plan_rng.below(10)) - 6.0;
      if (desc.users > 1 && chance(plan_rng, 4)) plant.same_beam_users = 1;
      if (desc.interferers > 0) begin
        plant.interferer_qm = 2 * draw_range(plan_rng, 1, 4);
        plant.interferer_level_db = real'(plan_rng.below(21)) - 10.0;
        irc_jobs++;
      end
      if (Fr1Build) begin
        plant.spacing_hz = 30.0e3;
        plant.delay_spread_s = 100.0e-9;
      end
      if (cs_draws) begin
        plant.doppler_hz = 0.01 * real'(plan_rng.below(6)) * plant.spacing_hz;
        if (desc.sets() > 1) cs_jobs++;
      end
      plant.build(desc, mem_cfg.mem);
      if (chance(plan_rng, 10)) desc.noise_var = 0;
      else if (chance(plan_rng, 20)) desc.noise_var = 32'(plan_rng.next64() >> plan_rng.below(64));
      groups_posted += longint'(desc.groups());
    end

    // faults of the data path and of the rings; only one halt is expected at a time
    case (spec.fault)
      FaultRead:
      if (status == JobOk) begin
        if (chance(plan_rng, 30)) begin
          int point = int'(plan_rng.below(desc.basepoints()));
          int column = int'(plan_rng.below(desc.users + desc.interferers));
          int set = cs_draws ? int'(plan_rng.below(desc.sets())) : 0;
          mem_cfg.add_error_range(1'b0, desc.h_addr(point, column, set), VectorBytes);
        end else begin
          mem_cfg.add_error_range(1'b0, desc.y_addr(int'(plan_rng.below(desc.symbols)), int'(
                                  plan_rng.below(desc.nsc))), VectorBytes);
        end
        status = JobReadError;
        injected_read++;
      end
      FaultWrite:
      if (status == JobOk) begin
        int user = int'(plan_rng.below(desc.users));
        longint unsigned at = desc.llr_base[user] + plan_rng.below(desc.llr_bytes(user));
        mem_cfg.add_error_range(1'b1, at, 1 + plan_rng.below(8));
        status = JobWriteError;
        injected_write++;
      end
      FaultDescRead:
      if (halt_armed == 0) begin
        mem_cfg.add_error_range(1'b0, SqBase + longint'(sq_tail) * DescBytes, DescBytes,
                                RespSlverr, 1);
        halt_armed = 2;
        halt_index = sq_tail;
        injected_desc_read++;
      end
      default: ;
    endcase
    random_soft(index, desc, plant, status, detail);

    desc.write_to(mem_cfg.mem, SqBase + longint'(sq_tail) * DescBytes);
    if (spec.bad_code == int'(DescReserved))
      mem_cfg.mem.write8(SqBase + longint'(sq_tail) * DescBytes + reserved_offset(plan_rng),
                         8'h01 + 8'(plan_rng.below(255)));

    // bit 0 of the options is the soft-input option, so a poke there sets reserved bit 1 too
    if (spec.bad_code == int'(DescReserved)) begin
      longint unsigned options = SqBase + longint'(sq_tail) * DescBytes + OptionsOffset;
      if (mem_cfg.mem.read8(options) != 0)
        mem_cfg.mem.write8(options, mem_cfg.mem.read8(options) | 8'h02);
    end
    job = sb.expect_job(desc, sq_tail, status, detail, status != JobDescError);
    random_jobs.push_back(job);
    if (desc.soft_input()) begin
      int code = sb.model.job_error(mem_cfg.mem, SqBase + longint'(sq_tail) * DescBytes);
      int expected = status == JobDescError ? detail : 0;
      expect_true(code == expected, $sformatf(
                  "job %0d: the model's checks give 0x%02x, the test expects 0x%02x", job.number,
                  code, expected));
    end
    if (status == JobWriteError) begin
      lup_error_range range = mem_cfg.error_ranges[$];
      job.free_bytes(range.lo - LlrBurstBytes, range.hi - range.lo + 2 * LlrBurstBytes);
    end
    if (spec.fault == FaultCplWrite && halt_armed == 0) begin
      longint unsigned index = longint'((sb.cq_first + job.number) % int'(RingSize));
      mem_cfg.add_error_range(1'b1, CqBase + index * CplEntryBytes, CplEntryBytes, RespSlverr, 1);
      sb.lose_entry(job);
      halt_armed = 3;
      injected_cpl_write++;
    end
    sq_tail = (sq_tail + 1) & RingMask;
    if (sq_tail == 0) sq_wraps++;
  endtask

  // A reset that an option asks for comes once half the jobs and the widest one are done, so
  // that the seed keeps most of its checks.
  function automatic bit forced_reset_ready();
    if (jobs_completed < random_plan.size() / 2) return 1'b0;
    if (wide_index < 0) return 1'b1;
    return random_jobs.size() > wide_index && random_jobs[wide_index].entry_sequence >= 0;
  endfunction

  // Aborts, watchdog expiries and resets wait while a job of +wide_job runs, so that it
  // completes.
  function automatic bit wide_job_running();
    if (wide_index < 0 || random_jobs.size() <= wide_index) return 1'b0;
    return random_jobs[wide_index].entry_sequence < 0;
  endfunction

  // the widest job completed OK, with its LLRs checked
  function automatic bit wide_job_checked();
    lup_sb_job job;
    if (wide_index < 0 || random_jobs.size() <= wide_index) return 1'b0;
    job = random_jobs[wide_index];
    return job.entry_sequence >= 0 && job.status == JobOk && job.check_llrs &&
        job.other_status.size() == 0;
  endfunction

  // A reserved byte of the descriptor. In the 16-layer build 0x34 to 0x37 hold the bits per
  // symbol of users 8 to 15, so its draw takes 0x07, 0x38, 0x39 and the tail at 0xC0. Byte
  // 0x06 holds the interference vector count, and the two draws that once named it and 0x07
  // both name 0x07. Bytes 0x3A to 0x3F hold prior_base, and the draws that once named them
  // name a reserved byte below, so every later draw of the seed is kept.
  function automatic longint unsigned reserved_offset(lup_rng rng);
    longint unsigned pick;
    if (DescBytes == 128) begin
      pick = rng.below(12);
      return 64'h34 + ((pick < 6) ? pick : pick - 6);
    end
    pick = rng.below(74);
    if (pick < 2) return 64'h07;
    if (pick < 4) return 64'h38 + pick - 2;
    if (pick < 10) return 64'hc0 + pick - 4;
    return 64'hc0 + pick - 10;
  endfunction

  // a batch of descriptors, rung once or one at a time
  task automatic random_post();
    int head;
    int room;
    int batch;
    bit each = chance(soft_rng, 30);
    random_read_sq_head(head);
    room = ring_distance(sq_tail, head) - 1;
    if (room < 0) room += int'(RingSize);
    batch = draw_range(soft_rng, 1, 6);
    if (batch > room) batch = room;
    if (batch > random_plan.size() - next_job) batch = random_plan.size() - next_job;
    for (int i = 0; i < batch; i++) begin
      random_submit(next_job++);
      if (each) begin
        u_apb.write_ok(RegSqTail, 32'(sq_tail));
        repeat (soft_rng.below(40)) @(negedge clk);
      end
    end
    if (batch > 0) begin
      repeat (soft_rng.below(20)) @(negedge clk);
      u_apb.write_ok(RegSqTail, 32'(sq_tail));
      if (chance(soft_rng, 10)) u_apb.write_ok(RegSqTail, 32'(sq_tail));
      progress_cycle = cycle;
    end
  endtask

  // completions: every new entry in order, then the ring freed, to a few entries of room
  // when the engine is to see a full ring
  task automatic random_service();
    logic [31:0] irq_status;
    logic [31:0] value;
    int tail;
    random_read_irq_status(irq_status);
    u_apb.read_ok(RegCqTail, value);
    tail = int'(value[5:0]);
    expect_true(value[31:6] == 0 && ring_distance(cq_head, tail) <= sb.pending.size(), $sformatf(
                "CQ_TAIL 0x%08x with %0d entries checked up to %0d and %0d jobs pending",
                value,
                jobs_completed,
                cq_head,
                sb.pending.size()
                ));
    while (cq_head != tail) begin
      lup_sb_job job = sb.check_completion(cq_head);
      if (job == null) break;
      cq_head = (cq_head + 1) & RingMask;
      if (cq_head == 0) cq_wraps++;
      jobs_completed++;
      progress_cycle = cycle;
    end
    random_map_sequences();
    if (cq_room > 0) u_apb.write_ok(RegCqHead, 32'((cq_head + cq_room + 1) & RingMask));
    else u_apb.write_ok(RegCqHead, 32'(cq_head));
    if (irq_status[IrqDone]) begin
      logic slverr;
      u_apb.write(RegIrqStatus, 32'(1 << IrqDone), slverr, {3'(soft_rng.below(8)), 1'b1});
    end
    if (chance(soft_rng, 30)) random_check_last();
  endtask

  // a halt, with its cause, its interrupt bits and a restart
  task automatic random_halt(logic [31:0] status);
    logic [31:0] value;
    logic [31:0] cause;
    u_apb.read_ok(RegHaltCause, cause);
    expect_true(halt_armed != 0 && cause == 32'(halt_armed), $sformatf(
                "halted with HALT_CAUSE 0x%08x, expected %0d", cause, halt_armed));
    random_read_irq_status(value);
    expect_true(value[IrqHalt] == (cause != 1) && value[IrqWdog] == (cause == 4), $sformatf(
                "IRQ_STATUS 0x%08x after a halt of cause %0d", value, cause));
    expect_true(!status[StatusBusy] && !status[StatusHung] && !status[2], $sformatf(
                "STATUS 0x%08x when halted", status));
    if (halt_armed == 2)
      reg_check(RegSqHead, 32'(halt_index), '1, "SQ_HEAD after a descriptor read error");

    // an entry lost to its error response is retired here when no entry followed it
    if (halt_armed == 3) begin
      random_service();
      sb.retire_lost_jobs();
      random_map_sequences();
    end
    u_apb.write_ok(RegIrqStatus, 32'((1 << IrqHalt) | (1 << IrqWdog)));
    if (halt_armed == 4) begin
      u_apb.write_ok(RegWdogLimit, wdog_normal);
      wdog_written = wdog_normal;
    end
    last_halt_cause = int'(cause[7:0]);
    halt_armed = 0;
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
    u_apb.read_ok(RegStatus, value);
    expect_true(value[CtrlEnable] && !value[StatusHalted], $sformatf(
                "STATUS 0x%08x after the restart", value));
  endtask

  // registers read and written while jobs run
  task automatic random_registers();
    logic [31:0] value;
    logic slverr;
    int head;
    case (soft_rng.below(10))
      0: begin
        logic [ApbAddrWidth-1:0] addr = 12'(32'h5c + 4 * soft_rng.below(1000));
        if (chance(soft_rng, 50)) begin
          u_apb.read(addr, value, slverr);
          expect_true(slverr && value == 0, $sformatf(
                      "read of unmapped 0x%03x: PSLVERR %b data 0x%08x", addr, slverr, value));
        end else begin
          u_apb.write(addr, 32'(soft_rng.next64()), slverr);
          expect_true(slverr, $sformatf("write of unmapped 0x%03x without PSLVERR", addr));
        end
      end
      1: begin
        logic [ApbAddrWidth-1:0] read_only[$] = '{
            RegId,
            RegBuild,
            RegStatus,
            RegHaltCause,
            RegLastStatus,
            RegLastSequence,
            RegLastCookieLo
        };
        u_apb.write(read_only[soft_rng.below(read_only.size())], 32'(soft_rng.next64()), slverr);
        expect_true(!slverr, "PSLVERR on a write of a read-only register");
        u_apb.prot = 3'(soft_rng.below(8));
        reg_check(RegId | 12'(soft_rng.below(4)), IdValue, '1, "ID after a read-only write");
        u_apb.prot = '0;
      end
      2: begin
        reg_check(RegSqBaseLo, SqBase[31:0], '1, "SQ_BASE_LO");
        reg_check(RegCqBaseHi, {16'h0, CqBase[47:32]}, '1, "CQ_BASE_HI");
        reg_check(RegSqTail, 32'(sq_tail), '1, "SQ_TAIL");
        reg_check(RegIrqEnable, 32'(irq_enable_now), '1, "IRQ_ENABLE");
        reg_check(RegWdogLimit, wdog_written, '1, "WDOG_LIMIT");
      end
      3: begin
        // locked while enabled
        if (halt_armed == 0) begin
          u_apb.write_ok(RegSqBaseLo, 32'(soft_rng.next64()));
          u_apb.write_ok(RegCqBaseHi, 32'(soft_rng.next64()));
          reg_check(RegSqBaseLo, SqBase[31:0], '1, "SQ_BASE_LO written while enabled");
          reg_check(RegCqBaseHi, {16'h0, CqBase[47:32]}, '1, "CQ_BASE_HI written while enabled");
        end
      end
      4: begin
        // a head beyond the tail would show at once
        if (halt_armed == 0 && ring_distance(sq_seen_head, sq_tail) < 40) begin
          u_apb.write_ok(RegSqHead, 32'((sq_tail + 1 + soft_rng.below(20)) & RingMask));
          random_read_sq_head(head);
        end
      end
      5: begin
        if (halt_armed == 0 && sb.pending.size() < 40) begin
          u_apb.write_ok(RegCqTail, 32'((cq_head + int'(RingSize) - 1 - soft_rng.below(8)) &
                                        RingMask));
          u_apb.read_ok(RegCqTail, value);
          expect_true(ring_distance(cq_head, int'(value[5:0])) <= sb.pending.size(), $sformatf(
                      "CQ_TAIL 0x%08x after a write while enabled", value));
        end
      end
      6: random_write_irq_enable(3'(soft_rng.below(8)), 4'(soft_rng.below(16)));
      7: begin
        u_apb.read_ok(RegCtrl | 12'(soft_rng.below(4)), value);
        expect_true(value[31:1] == 0 && (halt_armed != 0 || value[CtrlEnable]), $sformatf(
                    "CTRL 0x%08x", value));
      end
      8: random_check_last();
      default: begin
        random_read_status(value);
        random_read_sq_head(head);
      end
    endcase
  endtask

  // Only the jobs whose entries are written and the two after them can hold a slot, so
  // only they may take the status of an abort or a watchdog expiry.
  task automatic random_allow_kill(input int status);
    logic [31:0] value;
    int reach;
    u_apb.read_ok(RegCqTail, value);
    reach = ring_distance(cq_head, int'(value[5:0])) + 2;
    foreach (sb.pending[i]) if (i < reach) sb.pending[i].allow_status(status);
  endtask

  // abort with jobs in flight; each may end aborted, or with its own status if it had finished
  task automatic random_abort();
    logic [31:0] value;
    halt_armed = 1;
    injected_abort++;
    aborts_left--;
    u_apb.write_ok(RegCtrl, chance(soft_rng, 30) ? 32'h3 : 32'(1 << CtrlAbort));
    random_allow_kill(JobAborted);
    u_apb.read_ok(RegStatus, value);
    expect_true(!value[CtrlEnable], $sformatf("STATUS 0x%08x after an abort", value));
  endtask

  // Reads and write responses held until the watchdog expires. The small limit applies from
  // the next restart of the count, so the stall waits for one R beat or B response first.
  task automatic random_watchdog();
    int unsigned limit = 200 + soft_rng.below(1500);
    logic [31:0] value;
    longint unsigned beats;
    longint unsigned responses;
    longint unsigned start;
    bit hung = 1'b0;
    random_read_status(value);
    $display("%s: watchdog test in cycle %0d, STATUS 0x%08x", test_name, cycle, value);
    if (!value[StatusBusy] || value[9:8] == 0) return;
    wdogs_left--;
    wdog_stalling = 1'b1;
    while (stall_busy) @(negedge clk);
    cq_room = 0;
    random_service();

    u_apb.write_ok(RegWdogLimit, limit);
    wdog_written = limit;
    beats = mem_cfg.read_beats;
    responses = last_b_cycle;
    start = cycle;
    while (mem_cfg.read_beats == beats && last_b_cycle == responses && cycle < start + 5000)
      @(negedge clk);
    mem_cfg.stall_read_data = 1'b1;
    mem_cfg.stall_write_resp = 1'b1;

    start = cycle;
    while (cycle < start + 3 * limit + 20000) begin
      u_apb.read_ok(RegStatus, value);
      if (value[StatusHung]) begin
        hung = 1'b1;
        break;
      end
      if (!value[StatusBusy]) break;
      repeat (30) @(negedge clk);
    end
    if (hung) begin
      random_allow_kill(JobTimeout);
      halt_armed = 4;
      injected_wdog++;
      random_read_irq_status(value);
      expect_true(value[IrqWdog], $sformatf("IRQ_STATUS 0x%08x when hung", value));
      u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
      u_apb.read_ok(RegStatus, value);
      expect_true(value[StatusHung] && !value[CtrlEnable], $sformatf(
                  "STATUS 0x%08x after ENABLE while hung", value));
      repeat (soft_rng.below(500)) @(negedge clk);
    end else begin
      expect_true(!value[StatusBusy], $sformatf(
                  "STATUS 0x%08x, the watchdog of %0d cycles did not expire with the bus held",
                  value,
                  limit
                  ));
      u_apb.write_ok(RegWdogLimit, wdog_normal);
      wdog_written = wdog_normal;
    end
    mem_cfg.stall_read_data = 1'b0;
    mem_cfg.stall_write_resp = 1'b0;
    wdog_stalling = 1'b0;
  endtask

  // Reset of block and memory with bursts open, and an access in the first cycle after it.
  // The jobs in flight are lost, and the rings start again at new places.
  task automatic random_reset();
    logic [31:0] value;
    logic slverr;
    longint unsigned access;
    longint unsigned expected;
    bit write = chance(soft_rng, 50);
    int pending = sb.pending.size();
    resets_left--;
    injected_reset++;
    random_irq_checks = 1'b0;
    reset_block(1'b1, 1'b1, longint'(draw_range(soft_rng, 2, 8)), 0, longint'(reset_latency), write,
                value, slverr, access);
    expected = access > reset_leave_cycle ? access : reset_leave_cycle;
    expect_true(apb_done_cycle == expected && !slverr, $sformatf(
                "access in cycle %0d after a reset left in %0d: PREADY in %0d, PSLVERR %b",
                access,
                reset_leave_cycle,
                apb_done_cycle,
                slverr
                ));
    if (write) begin
      reg_check(RegWdogLimit, 32'h0000_5a5a, '1, "WDOG_LIMIT written in the first cycle");
      u_apb.write_ok(RegWdogLimit, 32'h0);
    end else begin
      expect_true(value == IdValue, $sformatf("ID reads 0x%08x in the first cycle", value));
    end
    check_reset_values("after a reset in traffic");
    jobs_lost += pending;
    mem_cfg.error_ranges.delete();
    halt_armed = 0;
    last_halt_cause = 0;
    irq_enable_now = '0;
    sequence_job.delete();
    jobs_mapped = random_jobs.size();
    random_irq_checks = 1'b1;
    random_engine_start();
  endtask

  // write backpressure and held reads in short bursts on one channel at a time, and latencies
  // that change now and then
  task automatic random_stalls();
    while (!stalls_stop) begin
      repeat (200 + stall_rng.below(2500)) @(negedge clk);
      if (stalls_stop) break;
      if (chance(stall_rng, 20)) begin
        mem_cfg.read_latency = draw_range(stall_rng, 1, latency_read_max);
        mem_cfg.write_latency = draw_range(stall_rng, 1, latency_write_max);
      end
      if (wdog_stalling) continue;
      stall_busy = 1'b1;
      case (stall_rng.below(4))
        0: mem_cfg.stall_reads = 1'b1;
        1: mem_cfg.stall_writes = 1'b1;
        2: mem_cfg.stall_write_resp = 1'b1;
        default: mem_cfg.stall_read_data = 1'b1;
      endcase
      repeat (20 + stall_rng.below(380)) @(negedge clk);
      mem_cfg.stall_reads = 1'b0;
      mem_cfg.stall_writes = 1'b0;
      mem_cfg.stall_write_resp = 1'b0;
      mem_cfg.stall_read_data = 1'b0;
      stall_busy = 1'b0;
    end
  endtask

  task automatic test_random();
    int unsigned budget = RandomBudget;
    int jobs_cap = 0;
    int faults;
    logic [31:0] value;
    int unsigned drop_periods[7] = '{0, 2, 3, 4, 6, 8, 16};

    plan_rng = new(longint'(seed) * 64'h2545_f491 + 17);
    prior_rng = new(longint'(seed) * 64'hc2b2_ae35 + 59);
    soft_rng = new(longint'(seed) * 64'h9e37_79b1 + 29);
    stall_rng = new(longint'(seed) * 64'h85eb_ca6b + 43);
    faults = int'(plan_rng.below(3) != 0);
    void'($value$plusargs("faults=%d", faults));
    void'($value$plusargs("budget=%d", budget));
    void'($value$plusargs("jobs=%d", jobs_cap));
    wide_forced = $test$plusargs("wide_job");
    irc_draws = $test$plusargs("irc");
    irc_jobs = 0;
    cs_draws = $test$plusargs("cs");
    cs_jobs = 0;
    soft_jobs = 0;
    soft_refused = 0;
    irc_rejected = 0;
    reset_forced = $test$plusargs("reset_in_traffic");
    reset_latency = int'(reset_leave_cycle - reset_release_cycle);

    // bus and software behavior of the seed
    latency_read_max = draw_range(soft_rng, 1, 300);
    latency_write_max = draw_range(soft_rng, 1, 300);
    mem_cfg.read_latency = draw_range(soft_rng, 1, latency_read_max);
    mem_cfg.write_latency = draw_range(soft_rng, 1, latency_write_max);
    mem_cfg.drop_period = drop_periods[soft_rng.below(7)];
    wdog_normal = chance(soft_rng, 25) ? 0 : 32'(draw_range(soft_rng, RandomWdogMin, 40000));
    aborts_left = faults != 0 ? int'(soft_rng.below(3)) : 0;
    wdogs_left = faults != 0 && chance(soft_rng, 70) ? 1 : 0;
    resets_left = faults != 0 && chance(soft_rng, 40) ? 1 : 0;
    if (reset_forced) resets_left = 1;
    $display("%s: read latency up to %0d, write latency up to %0d, drop period %0d, watchdog %0d",
             test_name, latency_read_max, latency_write_max, mem_cfg.drop_period, wdog_normal);

    random_make_plan(faults != 0, budget, jobs_cap);
    injected_read = 0;
    injected_write = 0;
    injected_desc_read = 0;
    injected_cpl_write = 0;
    injected_abort = 0;
    injected_wdog = 0;
    injected_reset = 0;
    next_job = 0;
    sq_wraps = 0;
    cq_wraps = 0;
    cq_room = 0;
    halt_armed = 0;
    last_halt_cause = 0;
    jobs_lost = 0;
    jobs_completed = 0;
    jobs_mapped = 0;
    groups_posted = 0;
    stalls_stop = 1'b0;
    stall_busy = 1'b0;
    wdog_stalling = 1'b0;
    random_engine_start();
    random_irq_checks = 1'b1;
    progress_cycle = cycle;
    fork
      random_stalls();
    join_none

    while (next_job < random_plan.size() || sb.pending.size() > 0 || halt_armed != 0) begin
      int pick = int'(soft_rng.below(100));
      if (next_job < random_plan.size() && pick < 30) random_post();
      if (pick >= 20 && pick < 60 || irq) random_service();
      if (chance(soft_rng, 15)) random_registers();
      if (chance(soft_rng, 25)) begin
        random_read_status(value);
        if (value[StatusHalted]) random_halt(value);
      end

      // events in flight
      if (halt_armed == 0 && sb.pending.size() > 0 && !wide_job_running() && chance(soft_rng, 3))
      begin
        if (aborts_left > 0 && chance(soft_rng, 50)) random_abort();
        else if (wdogs_left > 0) random_watchdog();
      end
      if (resets_left > 0 && sq_wraps > 0 && cq_wraps > 0 && sb.pending.size() > 0 &&
          u_mem.open_bursts() > 0 &&
          (reset_forced ? forced_reset_ready() : !wide_job_running() && chance(soft_rng, 5)))
        random_reset();

      // slow software, and a ring kept nearly full
      if (chance(soft_rng, 2)) cq_room = chance(soft_rng, 50) ? 0 : draw_range(soft_rng, 1, 3);
      if (chance(soft_rng, 3)) repeat (draw_range(soft_rng, 500, 6000)) @(negedge clk);
      else if (chance(soft_rng, 50)) repeat (soft_rng.below(200)) @(negedge clk);
      else begin
        int waited = 0;
        while (!irq && waited < 2000) begin
          @(negedge clk);
          waited++;
        end
      end

      if (cycle > progress_cycle + RandomStallLimit) begin
        expect_true(1'b0, $sformatf(
                    "no progress for %0d cycles: %0d jobs pending, halt %0d expected",
                    RandomStallLimit,
                    sb.pending.size(),
                    halt_armed
                    ));
        break;
      end
    end

    // quiet bus, then the final state
    stalls_stop = 1'b1;
    while (stall_busy) @(negedge clk);
    cq_room = 0;
    random_service();
    random_irq_checks = 1'b0;
    reg_check(RegStatus, 32'(1 << CtrlEnable), 32'h33f, "STATUS at the end");
    reg_check(RegSqHead, 32'(sq_tail), '1, "SQ_HEAD at the end");
    reg_check(RegCqTail, 32'(cq_head), '1, "CQ_TAIL at the end");
    reg_check(RegHaltCause, 32'(last_halt_cause), 32'hff, "HALT_CAUSE at the end");
    random_check_last();
    u_apb.write_ok(RegIrqStatus, 32'h7);
    repeat (3) @(negedge clk);
    expect_true(!irq, "irq high after every cause was cleared");
    if (jobs_cap == 0)
      expect_true(sq_wraps > 0 && cq_wraps > 0, $sformatf(
                "the rings did not wrap: submission %0d, completion %0d times", sq_wraps, cq_wraps));
    if (reset_forced)
      expect_true(injected_reset > 0, "no reset under traffic with +reset_in_traffic");
    if (wide_forced && jobs_cap == 0)
      expect_true(wide_job_checked(), $sformatf(
                  "job %0d of 3,300 subcarriers did not complete with its LLRs checked", wide_index));
    $display("%s: %0d completion responses raised irq in time, %0d late", test_name,
             irq_b_checked, irq_late);
    if (irc_draws) begin
      $display("%s: %0d jobs with interference vectors run, %0d rejected for U + K", test_name,
               irc_jobs, irc_rejected);
      expect_true(irc_jobs > 0, "no job with interference vectors ran with +irc");
    end
    if (cs_draws) begin
      $display("%s: %0d jobs with channel sets run", test_name, cs_jobs);
      expect_true(cs_jobs > 0, "no job with channel sets ran with +cs");
    end
    $display("%s: %0d jobs with priors run, %0d refused with BUILD.SOFT = 0", test_name,
             soft_jobs, soft_refused);
    if (random_plan.size() >= RandomSoftJobs)
      expect_true(soft_jobs + soft_refused > 0, $sformatf(
                  "%0d jobs and none with priors", random_plan.size()));
    $display(
        "random seed %0d %s: %0d jobs (%0d completed, %0d lost to reset), %0d groups, %0d LLR bytes checked, errors injected: %0d read, %0d write, %0d descriptor read, %0d completion write, %0d abort, %0d watchdog, %0d reset; %0d cycles",
        seed, Users > 8 ? "16-layer" : Fr1Build ? "FR1" : "FR2", random_plan.size(), jobs_completed, jobs_lost,
        groups_posted, sb.llr_bytes_checked, injected_read, injected_write, injected_desc_read,
        injected_cpl_write, injected_abort, injected_wdog, injected_reset, cycle);
  endtask
