  // users that the format does not resolve

  localparam int PairSalt = 4900;
  localparam int ClosePairSalt = 4901;
  localparam int PairJobs = 4;
  localparam real ClosePairOffset = 1.0e-4;
  localparam real ConfidentWrongShare = 0.01;
  localparam real ResolvedBitErrorRate = 1.0e-3;
  localparam real ResolvedSinrMinDb = 30.0;

  function automatic real constellation_energy(int qm);
    case (qm)
      2: return 2.0;
      4: return 10.0;
      6: return 42.0;
      default: return 170.0;
    endcase
  endfunction

  // The level that user 2's mean |LLR| must reach. An LLR is 16 SINR |t| / c^2 in 1/4 nat, and
  // every point of the grid has |t| of 1 or more in every bit. The level allows the block's
  // term to fall 6 dB below the float SINR and counts as zero every LLR whose |t| the noise
  // takes below 1/2, which happens with a probability below exp(-SINR / (4 c^2)).
  function automatic real resolved_level(real sinr, int qm);
    real energy = constellation_energy(qm);
    real bound = 2.0 * sinr / energy;
    if (bound > 127.0) bound = 127.0;
    return (1.0 - $exp(-sinr / (4.0 * energy))) * bound;
  endfunction

  // user 2's LMMSE SINR at its worst subcarrier, from the true channels, with the larger of
  // the data's noise and the descriptor's N0 and with every user's estimation error as noise
  function automatic real resolved_sinr(lup_job_desc desc, lup_plant plant);
    real estimate_var = plant.perfect_estimate ? 0.0 :
        NominalPower * $pow(10.0, -plant.est_snr_db / 10.0);
    real noise = real'(desc.noise_var) / NoiseLsbInv;
    real worst = 0.0;
    if (plant.noise_var > noise) noise = plant.noise_var;
    noise += real'(desc.users) * estimate_var;
    for (int k = 0; k < desc.nsc; k++) begin
      real sinr = plant.lmmse_sinr(2, desc.users, k, noise);
      if (k == 0 || sinr < worst) worst = sinr;
    end
    return worst;
  endfunction

  // Cases 1 and 2 take the slot of 16-QAM users whose user 1 has exactly user 0's channel,
  // with exact estimates and data at 30 dB. Case 3 takes 64-QAM users whose paths are
  // ClosePairOffset apart in sin(angle), at 35 dB with estimates 45 dB below the signal. User 2
  // is an independent line-of-sight user. A negative noise_var keeps the plant's N0.
  task automatic submit_pair_job(input int case_number, input longint noise_var,
                                 input bit with_priors, output lup_job_desc desc,
                                 output lup_plant plant, output lup_sb_job job, output real level);
    int qm[MaxUsers] = '{4, 4, 4, 0, 0, 0, 0, 0};
    bit close = case_number == 3;
    real sinr;
    string label;
    if (close) qm = '{6, 6, 6, 0, 0, 0, 0, 0};
    if (with_priors) desc = make_soft_job(3, 1, 5, 48, qm);
    else desc = make_job(3, 1, 5, 48, 0, qm);
    plant = draw(desc, close ? ClosePairSalt : PairSalt);
    plant.single_path = 1'b1;
    plant.gain_spread_db = 0.0;
    if (close) begin
      plant.pair_offset = ClosePairOffset;
      plant.snr_db = 35.0;
      plant.est_snr_db = 45.0;
    end else begin
      plant.same_beam_users = 1;
      plant.snr_db = 30.0;
      plant.perfect_estimate = 1'b1;
    end
    plant.build(desc, mem_cfg.mem);

    // priors with a mean of 8 and a standard deviation of 8 toward the sent bit, r = 1.0
    if (with_priors) begin
      plant.prior_info = lup_plant::mutual_info(2.0);
      plant.write_priors(desc, mem_cfg.mem);
      check_floored_priors(desc, plant);
      for (int u = 0; u < desc.users; u++) begin
        plant.precision[u] = 256;
        mem_cfg.mem.write16(desc.prior_base + 64'(2 * u), 16'sd256);
      end
    end

    if (noise_var >= 0) desc.noise_var = int'(noise_var);
    label = $sformatf("job %0d, case %0d at N0 %0d", sb.jobs_submitted, case_number,
                      desc.noise_var);
    if (close) begin
      expect_true(desc.noise_var == 83, $sformatf("%s: the plant's N0 is not 83", label));
    end else begin
      bit equal = 1'b1;
      for (int p = 0; p < desc.basepoints(); p++)
        for (int i = 0; i < int'(VectorBytes); i++)
          if (mem_cfg.mem.read8(desc.h_addr(p, 0) + 64'(i)) !=
              mem_cfg.mem.read8(desc.h_addr(p, 1) + 64'(i)))
            equal = 1'b0;
      expect_true(equal, $sformatf("%s: the estimates of users 0 and 1 differ", label));
    end

    sinr = resolved_sinr(desc, plant);
    level = resolved_level(sinr, desc.qm[2]);
    $display("%s: %s: user 2 LMMSE SINR %.1f dB at its worst subcarrier, mean |LLR| level %.2f",
             test_name, label, 10.0 * $log10(sinr), level);
    expect_true(sinr >= $pow(10.0, ResolvedSinrMinDb / 10.0), $sformatf(
                "%s: user 2's SINR is below %.0f dB, so the case has no resolved user", label,
                ResolvedSinrMinDb));

    if (with_priors) soft_submit(desc, null, job);
    else submit(desc, null, job);
  endtask

  // Users 0 and 1 may give the wrong bit with an LLR of 100 or more for at most 1% of their
  // LLRs. User 2 must stay resolved: hard decisions below a bit error rate of 1e-3 and a mean
  // |LLR| at the level of its SINR.
  function automatic void check_pair_llrs(lup_job_desc desc, lup_plant plant, lup_sb_job job,
                                          real level, int case_number, bit from_model);
    byte block_llrs[];
    for (int u = 0; u < desc.users; u++) begin
      string label = $sformatf("job %0d, case %0d at N0 %0d, %0s user %0d", job.number,
                               case_number, desc.noise_var, from_model ? "model" : "block", u);
      int count = int'(desc.llr_bytes(u));
      int confident = 0;
      int wrong = 0;
      int errors = 0;
      real mean = 0.0;
      if (!from_model) read_user_llrs(desc, u, block_llrs);
      for (int i = 0; i < count; i++) begin
        byte llr = from_model ? job.result.llr[u][i] : block_llrs[i];
        int magnitude = (llr < 0) ? -int'(llr) : int'(llr);
        bit bad = llr == 0 || ((llr > 0) == (plant.bits[u][i] != 0));
        mean += real'(magnitude);
        errors += int'(bad);
        if (magnitude >= ConfidentLlr) begin
          confident++;
          wrong += int'(bad);
        end
      end
      mean /= real'(count);
      if (u < 2) begin
        int limit = int'($floor(ConfidentWrongShare * real'(count)));
        $display("%s: %s: %0d of %0d LLRs at %0d or more, %0d of them wrong, pass at %0d or fewer",
                 test_name, label, confident, count, ConfidentLlr, wrong, limit);
        expect_true(wrong <= limit, $sformatf("%s: %0d confident LLRs give the wrong bit", label,
                                              wrong));
      end else begin
        real limit = ResolvedBitErrorRate * real'(count);
        $display(
            "%s: %s: %0d bit errors of %0d, pass below %.3f; mean |LLR| %.2f, pass at %.2f or more",
            test_name, label, errors, count, limit, mean, level);
        expect_true(real'(errors) < limit, $sformatf("%s: %0d bit errors", label, errors));
        expect_true(mean >= level, $sformatf("%s: mean |LLR| %.2f below %.2f", label, mean, level));
      end
    end
  endfunction

  // cases 1 to 3 back to back: N0 0, 256 and 1016 on the equal pair, then the close pair
  task automatic run_pair_cases(input bit with_priors);
    int cases[PairJobs] = '{1, 2, 2, 3};
    longint noise_vars[PairJobs] = '{0, 256, 1016, -1};
    lup_job_desc desc[PairJobs];
    lup_plant plant[PairJobs];
    lup_sb_job job[PairJobs];
    real level[PairJobs];
    bit soft_build = 1'b1;

    engine_init(0);
    if (with_priors) begin
      read_soft_build(soft_build);
      expect_true(soft_build, "BUILD.SOFT is 0, so the soft-input cases cannot run");
    end
    foreach (job[j])
      submit_pair_job(cases[j], noise_vars[j], with_priors, desc[j], plant[j], job[j], level[j]);
    run_jobs(PairJobs, job[PairJobs-1], PairJobs - 1);
    $display("%s: %0d bench errors, every status, LLR and statistic against the model, pass at 0",
             test_name, mem_cfg.report.errors);
    expect_true(mem_cfg.report.errors == 0, "the scoreboard found errors");
    if (!soft_build) return;

    foreach (job[j]) begin
      $display("%s: job %0d, case %0d at N0 %0d: %0d floored pivots, %0d saturations", test_name,
               job[j].number, cases[j], desc[j].noise_var, job[j].entry_floors,
               job[j].entry_saturations);
      check_pair_llrs(desc[j], plant[j], job[j], level[j], cases[j], 1'b1);
      check_pair_llrs(desc[j], plant[j], job[j], level[j], cases[j], 1'b0);
    end
  endtask

  task automatic test_unresolved_pair();
    run_pair_cases(1'b0);
  endtask

  task automatic test_soft_unresolved_pair();
    run_pair_cases(1'b1);
  endtask
