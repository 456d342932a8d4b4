module tb;
  import lup_pkg::*;

  localparam cfg_t Cfg = Users > 8 ? CfgL16 : CfgFr2;
  localparam int NumBatches = 60;
  localparam int FrameBeats = Antennas;
  // lane beats reach the interpolator's output 5 cycles after its input, and the
  // equalizer's done follows that eof by 6 cycles (lup_ipu, lup_eq)
  localparam int IpuLatency = 5;
  localparam int EqLatency = 6;
  localparam int MaxUsers = lup_dv_pkg::MaxUsers;
  localparam int BitsPerSymbol = lup_model_pkg::MaxBitsPerSymbol;

  typedef enum int {
    PriorsZero,
    PriorsSaturated,
    PriorsRandom,
    PriorsSmall,
    PriorKinds
  } prior_kind_e;

  typedef enum int {
    TermsFull,
    TermsSmall,
    TermsZero,
    TermKinds
  } term_kind_e;

  typedef struct {
    int users;
    int qm[MaxUsers];
  } job_t;

  typedef struct {
    longint       start;
    int           slot;
    bit           soft_input;
    int           valid_lanes;
    int           group;
    int           index;
    int           prior_kind;
    byte          prior[Lanes][MaxUsers][BitsPerSymbol];
    soft_terms_t  terms[Bpus];
    lane_interp_t interp[Lanes];
  } frame_t;

  typedef struct {
    longint cycle;
    int     slot;
    int     user;
    bit     valid_lane[Lanes];
    longint cancel_re[Lanes];
    longint cancel_im[Lanes];
    longint npi[Lanes];
  } beat_t;

  `include "unit_bench.svh"

  // design ports
  job_ctx_array_t job_ctx;
  prior_beat_t prior;
  ipu_soft_t ipu_soft;
  eq_out_t eq;
  pic_out_t pic;

  lup_pic #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .job_ctx_i(job_ctx),
    .prior_i  (prior),
    .soft_i   (ipu_soft),
    .eq_i     (eq),
    .pic_o    (pic)
  );

  lup_model_pkg::lup_ref_model model;
  frame_t frames[$];
  job_t batch_jobs[$][Slots];
  longint batch_start[$];
  beat_t expected[$];
  int beats_checked;
  int lanes_checked;
  int soft_frames;
  int plain_frames;
  int back_to_back;
  int partial_frames;
  int seen_kind[PriorKinds];
  int seen_bits[4];
  int max_users_frames;
  int tight_triples;
  int corner_frames;
  int spread_frames;
  int wide_lanes;
  int wide_npi_lanes;
  longint min_prior_to_done;
  longint max_prior_to_done;
  longint min_read_margin;
  longint min_rewrite_margin;

  function automatic longint signed_field(longint value, int width);
    return (value <<< (64 - width)) >>> (64 - width);
  endfunction

  function automatic byte random_prior(int kind);
    case (kind)
      PriorsZero: return 8'sd0;
      PriorsSaturated: return pick(2) == 0 ? 8'sd127 : -8'sd127;
      PriorsSmall: return byte'(int'($urandom_range(84, 0)) - 42);
      default: return byte'($urandom());
    endcase
  endfunction

  function automatic job_t random_job(int mode);
    job_t job;
    // 0: every user of 8 bits, 1: 2 bits, 2: mixed, 3 and 4: as 2 and 1 with every user
    job.users = (mode == 0 || mode >= 3) ? MaxUsers : 1 + pick(MaxUsers);
    foreach (job.qm[u]) begin
      case (mode)
        0: job.qm[u] = 8;
        1, 4: job.qm[u] = 2;
        default: job.qm[u] = 2 * (1 + pick(4));
      endcase
    end
    return job;
  endfunction

  function automatic logic signed [TWidth-1:0] random_t(int kind);
    case (kind)
      TermsFull: return TWidth'($urandom());
      TermsSmall: return TWidth'(int'($urandom_range(8191, 0)) - 4096);
      default: return '0;
    endcase
  endfunction

  // interpolation of a lane as the interpolator gives it, or any pair and weight
  function automatic void random_interp(ref frame_t f);
    int stride = pick(2) == 0 ? 5 : 15;
    int pair = pick(2);
    bit any = pick(4) == 0;
    for (int l = 0; l < Lanes; l++) begin
      int unit_a, unit_b, weight;
      if (any || l >= f.valid_lanes) begin
        unit_a = pick(Bpus);
        unit_b = pick(Bpus);
        weight = pick(1025);
      end else begin
        model.lane_weight(stride, f.valid_lanes, l, unit_a, unit_b, weight, pair);
      end
      f.interp[l].left   = BpuIdxWidth'(unit_a);
      f.interp[l].right  = BpuIdxWidth'(unit_b);
      f.interp[l].weight = InterpWeightWidth'(weight);
    end
  endfunction

  function automatic void random_terms(ref frame_t f, input int kind);
    for (int k = 0; k < Bpus; k++) begin
      for (int u = 0; u < Users; u++) begin
        // the diagonal and the entries of padded users are never read
        f.terms[k].n[u] = NoiseTermWidth'($urandom());
        if (kind == TermsZero) f.terms[k].n[u] = '0;
        for (int j = 0; j < Users; j++) begin
          f.terms[k].t[u][j].re = random_t(kind);
          f.terms[k].t[u][j].im = random_t(kind);
        end
      end
    end
  endfunction

  // every T part within 32 of -8, and a random noise term
  function automatic void near_bound_terms(ref frame_t f);
    for (int k = 0; k < Bpus; k++) begin
      for (int u = 0; u < Users; u++) begin
        f.terms[k].n[u] = NoiseTermWidth'($urandom());
        for (int j = 0; j < Users; j++) begin
          f.terms[k].t[u][j].re = TWidth'(-32768 + pick(32));
          f.terms[k].t[u][j].im = TWidth'(-32768 + pick(32));
        end
      end
    end
  endfunction

  // Every user of a lane takes the same corner symbol of 256-QAM, and every T entry is near -8
  // in both parts, so that all terms of a user's sum add up. The lane's quadrant sets which
  // part of the cancellation term reaches its extreme and with which sign.
  function automatic void corner_frame(ref frame_t f, input job_t job);
    for (int l = 0; l < Lanes; l++) begin
      int quadrant = (l + f.group) % 4;
      for (int j = 0; j < MaxUsers; j++) begin
        for (int q = 0; q < BitsPerSymbol; q++) begin
          f.prior[l][j][q] = 0;
          if (j < job.users && q < job.qm[j]) begin
            // the outer level of an axis takes t = -1 at every bit below the sign bit
            f.prior[l][j][q] = -8'sd127;
            if (q == 0 && quadrant[0]) f.prior[l][j][q] = 8'sd127;
            if (q == 1 && quadrant[1]) f.prior[l][j][q] = 8'sd127;
          end
        end
      end
    end
    near_bound_terms(f);
  endfunction

  // Every user of a lane leaves the sign bit of each axis at even odds and takes the other bits
  // as certain, which gives the largest variance of 256-QAM, and every T entry is near -8 in both
  // parts, so that the NPI reaches its extreme.
  function automatic void spread_frame(ref frame_t f, input job_t job);
    for (int l = 0; l < Lanes; l++) begin
      for (int j = 0; j < MaxUsers; j++) begin
        for (int q = 0; q < BitsPerSymbol; q++) begin
          f.prior[l][j][q] = 0;
          if (j < job.users && q < job.qm[j] && q >= 2) f.prior[l][j][q] = -8'sd127;
        end
      end
    end
    near_bound_terms(f);
  endfunction

  // expected beats of a soft-input frame from the reference model
  function automatic void expect_frame(const ref frame_t f, input job_t job, input longint done,
                                       output beat_t beats[]);
    shortint xh_re[Lanes][MaxUsers];
    shortint xh_im[Lanes][MaxUsers];
    int unsigned e[Lanes][MaxUsers];
    beats = new[job.users];
    for (int l = 0; l < Lanes; l++) begin
      for (int j = 0; j < MaxUsers; j++) begin
        xh_re[l][j] = 0;
        xh_im[l][j] = 0;
        e[l][j] = 0;
        if (j < job.users) begin
          model.soft_map(job.qm[j], f.prior[l][j], xh_re[l][j], xh_im[l][j], e[l][j]);
        end
      end
    end
    for (int u = 0; u < job.users; u++) begin
      beats[u].cycle = done + PicOutOffset + u * WalkSteps;
      beats[u].slot  = f.slot;
      beats[u].user  = u;
      for (int l = 0; l < Lanes; l++) begin
        shortint ta_re[MaxUsers];
        shortint ta_im[MaxUsers];
        shortint tb_re[MaxUsers];
        shortint tb_im[MaxUsers];
        int unit_a = int'(f.interp[l].left);
        int unit_b = int'(f.interp[l].right);
        int sat;
        longint cancel_re;
        longint cancel_im;
        longint npi;
        bit wide_re;
        bit wide_im;
        beats[u].valid_lane[l] = l < f.valid_lanes;
        beats[u].cancel_re[l] = 0;
        beats[u].cancel_im[l] = 0;
        beats[u].npi[l] = 0;
        if (l >= f.valid_lanes) continue;
        for (int j = 0; j < MaxUsers; j++) begin
          ta_re[j] = f.terms[unit_a].t[u][j].re;
          ta_im[j] = f.terms[unit_a].t[u][j].im;
          tb_re[j] = f.terms[unit_b].t[u][j].re;
          tb_im[j] = f.terms[unit_b].t[u][j].im;
        end
        model.cancel_user(job.users, u, int'(f.interp[l].weight), ta_re, ta_im,
                          int'(f.terms[unit_a].n[u]), tb_re, tb_im, int'(f.terms[unit_b].n[u]),
                          xh_re[l], xh_im[l], e[l], cancel_re, cancel_im, npi, sat);
        beats[u].cancel_re[l] = cancel_re;
        beats[u].cancel_im[l] = cancel_im;
        beats[u].npi[l] = npi;
        wide_re = cancel_re != signed_field(cancel_re, CancelWidth - 1);
        wide_im = cancel_im != signed_field(cancel_im, CancelWidth - 1);
        if (wide_re || wide_im) wide_lanes++;
        if (npi >= longint'(1) << (NpiWidth - 1)) wide_npi_lanes++;
      end
    end
  endfunction

  // the plan: batches of frames over both slots, each batch with its own jobs
  task automatic plan();
    longint next_start = 40;
    int group = 0;
    for (int b = 0; b < NumBatches; b++) begin
      job_t jobs[Slots];
      // the last batch holds the largest cancellation terms and NPIs
      bit corner = b == NumBatches - 1;
      int soft_mode = corner ? 2 : b % 4;
      int frames_in_batch = 6 + pick(10);
      longint last_done = 0;
      int max_users = 0;
      for (int s = 0; s < Slots; s++) begin
        jobs[s] = random_job(corner ? 0 : b < 2 ? b : pick(5));
        if (jobs[s].users > max_users) max_users = jobs[s].users;
      end
      batch_jobs.push_back(jobs);
      batch_start.push_back(next_start);
      for (int n = 0; n < frames_in_batch; n++) begin
        frame_t f;
        job_t job;
        int term_kind;
        beat_t beats[];
        f.start = next_start;
        f.slot = pick(Slots);
        job = jobs[f.slot];
        // soft and plain frames in both orders, or soft only, or at random
        case (soft_mode)
          0: f.soft_input = (n % 2) == 0;
          1: f.soft_input = (n % 2) == 1;
          2: f.soft_input = 1'b1;
          default: f.soft_input = pick(3) != 0;
        endcase
        f.valid_lanes = pick(3) == 0 ? 1 + pick(Lanes) : Lanes;
        f.group = group++;
        f.index = pick(13);
        f.prior_kind = b < 4 ? b : pick(PriorKinds);
        for (int l = 0; l < Lanes; l++) begin
          for (int j = 0; j < MaxUsers; j++) begin
            for (int q = 0; q < BitsPerSymbol; q++) begin
              f.prior[l][j][q] = 0;
              if (l < f.valid_lanes && j < job.users && q < job.qm[j]) begin
                f.prior[l][j][q] = random_prior(f.prior_kind);
              end
            end
          end
        end
        random_interp(f);
        term_kind = pick(TermKinds);
        random_terms(f, term_kind);
        if (corner && n % 2 == 0) begin
          f.prior_kind = PriorsSaturated;
          corner_frame(f, job);
          corner_frames++;
        end else if (corner) begin
          spread_frame(f, job);
          spread_frames++;
        end
        if (f.soft_input) begin
          longint done = f.start + FrameBeats - 1 + IpuLatency + EqLatency;
          expect_frame(f, job, done, beats);
          foreach (beats[u]) expected.push_back(beats[u]);
          last_done = done;
          soft_frames++;
          seen_kind[f.prior_kind]++;
          foreach (job.qm[u]) if (u < job.users) seen_bits[job.qm[u]/2-1]++;
          if (job.users == MaxUsers) max_users_frames++;
          if (f.valid_lanes < Lanes) partial_frames++;
        end else begin
          plain_frames++;
        end
        frames.push_back(f);
        if (b % 3 == 0 || pick(2) == 0) begin
          next_start += FrameBeats;
          if (n + 1 < frames_in_batch) back_to_back++;
        end else begin
          next_start += FrameBeats + 1 + pick(80);
        end
      end
      // the jobs change only once the batch's beats are out
      next_start = (last_done > next_start ? last_done : next_start) + PicOutOffset +
          max_users * WalkSteps + 10;
    end
  endtask

  // inputs of one cycle
  function automatic void drive(longint now, int batch, int first_frame);
    prior = '0;
    ipu_soft = '0;
    eq = '0;
    for (int s = 0; s < Slots; s++) begin
      job_ctx[s] = '0;
      job_ctx[s].valid = 1'b1;
      job_ctx[s].soft_input = 1'b1;
      job_ctx[s].users = UserCntWidth'(batch_jobs[batch][s].users);
      for (int u = 0; u < MaxUsers; u++) job_ctx[s].qm[u] = QmWidth'(batch_jobs[batch][s].qm[u]);
    end
    for (int n = first_frame; n < frames.size(); n++) begin
      frame_t f = frames[n];
      job_t job = batch_jobs[batch][f.slot];
      longint beat = now - f.start;
      frame_tag_t tag;
      if (beat < 0) break;
      tag = '0;
      tag.kind = FrameY;
      tag.slot = slot_t'(f.slot);
      tag.group = group_t'(f.group);
      tag.index = SymWidth'(f.index);
      tag.lane_mask = lane_mask_t'((32'(1) << f.valid_lanes) - 1);
      tag.soft_input = f.soft_input;
      if (beat < FrameBeats) begin
        prior.valid = 1'b1;
        prior.sof = beat == 0;
        prior.eof = beat == FrameBeats - 1;
        prior.slot = tag.slot;
        prior.soft_input = f.soft_input;
        if (f.soft_input) begin
          for (int p = 0; p < PriorBytesPerCycle; p++) begin
            int offset = int'(beat) * PriorBytesPerCycle + p;
            for (int j = 0; j < job.users; j++) begin
              if (offset >= 0 && offset < job.qm[j]) begin
                for (int l = 0; l < Lanes; l++) prior.bytes[l][p] = f.prior[l][j][offset];
              end
              offset -= job.qm[j];
            end
          end
        end
      end
      if (beat == FrameBeats - 1 + IpuLatency) begin
        ipu_soft.valid = 1'b1;
        ipu_soft.tag   = tag;
        for (int k = 0; k < Bpus; k++) ipu_soft.terms[k] = f.terms[k];
        for (int l = 0; l < Lanes; l++) ipu_soft.interp[l] = f.interp[l];
      end
      if (beat == FrameBeats - 1 + IpuLatency + EqLatency) begin
        eq.done = 1'b1;
        eq.tag  = tag;
      end
    end
  endfunction

  // time from a frame's last prior byte to its done
  function automatic longint prior_to_done(input frame_t f, input job_t job);
    int bytes = 0;
    longint last_byte;
    for (int j = 0; j < job.users; j++) bytes += job.qm[j];
    last_byte = f.start + (bytes + PriorBytesPerCycle - 1) / PriorBytesPerCycle - 1;
    return f.start + FrameBeats - 1 + IpuLatency + EqLatency - last_byte;
  endfunction

  longint end_cycle;

  initial begin
    start_bench();
    model = new(Users > 8, 1'b1);
    beats_checked = 0;
    lanes_checked = 0;
    soft_frames = 0;
    plain_frames = 0;
    back_to_back = 0;
    partial_frames = 0;
    max_users_frames = 0;
    tight_triples = 0;
    corner_frames = 0;
    spread_frames = 0;
    wide_lanes = 0;
    wide_npi_lanes = 0;
    min_prior_to_done = 1 << 30;
    min_read_margin = 1 << 30;
    min_rewrite_margin = 1 << 30;
    max_prior_to_done = 0;
    foreach (seen_kind[k]) seen_kind[k] = 0;
    foreach (seen_bits[m]) seen_bits[m] = 0;
    plan();
    foreach (frames[n]) begin
      if (n >= 2 && frames[n].soft_input && frames[n-1].soft_input && frames[n-2].soft_input &&
          frames[n].start == frames[n-2].start + 2 * FrameBeats) begin
        automatic int b = 0;
        while (b + 1 < batch_start.size() && batch_start[b+1] <= frames[n].start) b++;
        if (batch_jobs[b][frames[n-2].slot].users == MaxUsers) tight_triples++;
      end
      if (frames[n].soft_input) begin
        automatic int b = 0;
        automatic longint gap;
        while (b + 1 < batch_start.size() && batch_start[b+1] <= frames[n].start) b++;
        gap = prior_to_done(frames[n], batch_jobs[b][frames[n].slot]);
        if (gap < min_prior_to_done) min_prior_to_done = gap;
        if (gap > max_prior_to_done) max_prior_to_done = gap;
      end
    end
    end_cycle = expected[$].cycle + 50;
    job_ctx = '0;
    prior = '0;
    ipu_soft = '0;
    eq = '0;
    apply_reset();
    begin
      automatic int batch = 0;
      automatic int first_frame = 0;
      while (cycle < end_cycle) begin
        @(negedge clk);
        while (batch + 1 < batch_start.size() && batch_start[batch+1] <= cycle + 20) batch++;
        while (first_frame < frames.size() &&
               cycle > frames[first_frame].start + FrameBeats + IpuLatency + EqLatency) begin
          first_frame++;
        end
        drive(cycle, batch, first_frame);
      end
    end
    if (expected.size() != 0) begin
      $error("%0d beats missing, the next due in cycle %0d", expected.size(), expected[0].cycle);
      errors++;
    end
    foreach (seen_kind[k]) begin
      if (seen_kind[k] == 0) begin
        $error("stimulus missed a case: no soft frame of prior kind %0d", k);
        errors++;
      end
    end
    foreach (seen_bits[m]) begin
      if (seen_bits[m] == 0) begin
        $error("stimulus missed a case: no user of %0d bits", 2 * (m + 1));
        errors++;
      end
    end
    if (back_to_back == 0 || partial_frames == 0 || plain_frames == 0 || max_users_frames == 0 ||
        tight_triples == 0) begin
      $error(
          "stimulus missed a case: %0d back to back, %0d partial, %0d plain, %0d full, %0d tight",
          back_to_back, partial_frames, plain_frames, max_users_frames, tight_triples);
      errors++;
    end
    if (wide_lanes == 0) begin
      $error("stimulus missed a case: no cancellation term beyond %0d bits", CancelWidth - 1);
      errors++;
    end
    $display("%0d soft and %0d plain frames, %0d beats and %0d lanes checked", soft_frames,
             plain_frames, beats_checked, lanes_checked);
    if (wide_npi_lanes == 0) begin
      $error("stimulus missed a case: no NPI at or above 2^%0d", NpiWidth - 1);
      errors++;
    end
    $display("%0d corner frames, %0d lanes with a cancellation term beyond %0d bits",
             corner_frames, wide_lanes, CancelWidth - 1);
    $display("%0d frames of the largest variance, %0d lanes with an NPI at or above 2^%0d",
             spread_frames, wide_npi_lanes, NpiWidth - 1);
    $display("last prior byte to done: %0d to %0d cycles", min_prior_to_done, max_prior_to_done);
    $display("%0d soft frames back to back after a frame of every user", tight_triples);
    $display("symbols read at least %0d cycles after they were written", min_read_margin);
    $display("symbols written again at least %0d cycles after their last read", min_rewrite_margin);
    if (min_read_margin < 0 || min_rewrite_margin < 0) begin
      $error("symbol read and written in the wrong order");
      errors++;
    end
    finish_test();
  end

  // every beat against the model, at its cycle
  always @(posedge clk) begin
    if (rst_n && pic.valid) begin
      if (expected.size() == 0) begin
        $error("beat of user %0d without a frame", pic.user);
        errors++;
      end else begin
        automatic beat_t want = expected.pop_front();
        if (cycle != want.cycle || int'(pic.user) != want.user || int'(pic.slot) != want.slot) begin
          $error("beat of slot %0d user %0d in cycle %0d, expected slot %0d user %0d in %0d",
                 pic.slot, pic.user, cycle, want.slot, want.user, want.cycle);
          errors++;
        end
        for (int l = 0; l < Lanes; l++) begin
          automatic longint got_re = longint'(pic.cancel[l].re);
          automatic longint got_im = longint'(pic.cancel[l].im);
          automatic longint got_npi = longint'(pic.npi[l]);
          if (got_re != want.cancel_re[l] || got_im != want.cancel_im[l] ||
              got_npi != want.npi[l]) begin
            if (errors < 20) begin
              $error("user %0d lane %0d: cancel %0d %0d npi %0d, expected %0d %0d %0d", want.user,
                     l, got_re, got_im, got_npi, want.cancel_re[l], want.cancel_im[l], want.npi[l]);
            end
            errors++;
          end
          if (want.valid_lane[l]) lanes_checked++;
        end
        beats_checked++;
      end
    end
    if (rst_n && expected.size() != 0 && cycle > expected[0].cycle) begin
      $error("beat of user %0d due in cycle %0d missing", expected[0].user, expected[0].cycle);
      errors++;
      void'(expected.pop_front());
    end
  end

  // Slack of the symbol banks, seen at the design's write port and at the lanes'
  // read stage: a symbol may be read from the cycle after its write, and written
  // again in the cycle of its last read.
  longint written_at[2][MaxUsers];
  longint read_at[2][MaxUsers];
  int read_frame[2][MaxUsers];
  bit read_once[2][MaxUsers];

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_walk.write_valid) begin
        automatic int bank = int'(u_dut.u_walk.write_tag.seq[0]);
        automatic int user = int'(u_dut.u_walk.write_tag.user);
        if (read_once[bank][user] && read_frame[bank][user] != int'(u_dut.u_walk.write_tag.seq) &&
            cycle - read_at[bank][user] < min_rewrite_margin) begin
          min_rewrite_margin = cycle - read_at[bank][user];
        end
        written_at[bank][user] = cycle;
      end
      for (int j = 0; j < MaxUsers; j++) begin
        if (u_dut.u_walk.read_needs[j]) begin
          automatic int frame = int'(u_dut.u_walk.read_frame_q[1]);
          automatic int bank = frame % 2;
          if (!(read_once[bank][j] && read_frame[bank][j] == frame) &&
              cycle - written_at[bank][j] - 1 < min_read_margin) begin
            min_read_margin = cycle - written_at[bank][j] - 1;
          end
          read_at[bank][j] = cycle;
          read_frame[bank][j] = frame;
          read_once[bank][j] = 1'b1;
        end
      end
    end
  end

endmodule
