module lup_model_bpu_tb;

  import lup_model_pkg::*;
  import lup_model_test_pkg::*;

  localparam int TrialsPerLevel = 12;
  localparam int Levels = 4;

  // per-antenna SNR of the noise levels: 30, 10, 0 and -10 dB
  localparam real SnrDb[Levels] = '{30.0, 10.0, 0.0, -10.0};

  // Relative Frobenius error of W. A nominal W entry is about 2^7.5 LSB per part and z about
  // 2^9.5, so the stored rounding of W costs an RMS error of 2^-9.3 and that of z 2^-11.3,
  // which the back substitution amplifies by at most 1 / sqrt(lambda_min(A)), below 1.6 for 8
  // random users on 64 antennas and about 2 for 16. Together about 2^-9.1 for 8 users, so 2^-8
  // leaves a margin of about two, and somewhat less for 16 users.
  localparam real WTolerance = 1.0 / 256.0;

  // the specification bounds the relative error of the refined reciprocal by 2^-16
  localparam real RecipTolerance = 1.0 / 65536.0;

  // relative error of rsqrt: the seed is within 2^-6, two Newton steps leave 1.5^3 2^-24, and
  // the roundings of y to 2^-16 on a value above 0.5 add up to about 2^-15
  localparam real RsqrtTolerance = 1.0 / 16384.0;

  // N0 of 30 dB SNR at the nominal level, LSB 2^-30
  localparam int unsigned NoiseVar30dB = 262;

  // N0 of the close line-of-sight pair, 35 dB below the nominal entry power
  localparam int unsigned NoiseVarClose = 83;

  lup_ref_model model;
  int errors = 0;

  // users found by each test of an unresolved user over the run, tests 1 to 3
  int test_held[3] = '{0, 0, 0};

  // a vp truncation loses at most 2^e - 1 LSB of each part
  function automatic int vp_exponent(int re, int im);
    int e = 0;
    while (e < 7 && ((re >>> e) < -2048 || (re >>> e) > 2047 || (im >>> e) < -2048 ||
                     (im >>> e) > 2047))
    e++;
    return e;
  endfunction

  // A basepoint whose unresolved users the bench finds by the tests of the specification. The
  // model must mark the same users and give them a zero SINR term, and every other user the
  // term of mu / (1 - mu). `floored_users` lists the pivots that must be floored, which makes
  // those users unresolved, and an ordinary set must have no floor and no unresolved user.
  task automatic check_unresolved(
      input string label, input int users, input int columns, input int unsigned noise_var,
      input shortint hr[Antennas][MaxUsers], input shortint hi[Antennas][MaxUsers],
      input int floored_users[$], input bit ordinary);
    shortint wr[Antennas][MaxUsers], wi[Antennas][MaxUsers];
    int unsigned inv_bias[MaxUsers], sinr[MaxUsers];
    int sat, floors;
    int found = 0;
    real largest = 0.0;
    string marks = "";
    model.bpu(users, columns, noise_var, hr, hi, wr, wi, inv_bias, sinr, sat, floors);
    if (floors != floored_users.size()) begin
      $error("%s: %0d floored pivots, expected %0d", label, floors, floored_users.size());
      errors++;
    end
    foreach (floored_users[i]) begin
      if (model.last_floor_add[floored_users[i]] == 0) begin
        $error("%s: pivot %0d is not floored", label, floored_users[i]);
        errors++;
      end
    end
    for (int u = 0; u < users; u++) begin
      longint mu_raw, mu, x_re, x_im, sinr_old, inv_old, limit;
      bit held[3];
      bit unresolved;
      bench_gain(columns, u, hr, hi, wr, wi, mu_raw, x_re, x_im);
      mu = (mu_raw < 1) ? 1 : (mu_raw > 65535) ? 65535 : mu_raw;
      limit = mu * (65536 - mu);
      if (limit < (longint'(1) <<< 28)) limit = longint'(1) <<< 28;
      held[0] = model.last_floor_add[u] != 0;
      held[1] = mu_raw > 65536 + 4096;
      held[2] = ((x_re * x_re + x_im * x_im) <<< 6) > limit;
      unresolved = held[0] || held[1] || held[2];
      foreach (held[t]) test_held[t] += int'(held[t]);
      inv_old  = bench_inv_bias(mu);
      sinr_old = bench_sinr_term(mu);
      if (model.last_unresolved[u] != unresolved || model.last_gain_re[u] != x_re ||
          model.last_gain_im[u] != x_im) begin
        $error("%s: user %0d marked %0d with x (%0d, %0d), bench %0d with (%0d, %0d)", label, u,
               model.last_unresolved[u], model.last_gain_re[u], model.last_gain_im[u], unresolved,
               x_re, x_im);
        errors++;
      end
      if (inv_bias[u] != inv_old || sinr[u] != (unresolved ? 0 : sinr_old)) begin
        $error("%s: user %0d terms %0d %0d, bench %0d %0d (unresolved %0d)", label, u, inv_bias[u],
               sinr[u], inv_old, unresolved ? 0 : sinr_old, unresolved);
        errors++;
      end
      if (held[0] && !unresolved) begin
        $error("%s: floored user %0d is resolved", label, u);
        errors++;
      end
      if (ordinary && unresolved) begin
        $error("%s: user %0d of an ordinary set is unresolved", label, u);
        errors++;
      end
      if (unresolved) begin
        found++;
        marks = {marks, $sformatf(" %0d (tests", u)};
        foreach (held[t]) if (held[t]) marks = {marks, $sformatf(" %0d", t + 1)};
        marks = {marks, ")"};
      end else begin
        real gain = $sqrt(real'(x_re * x_re + x_im * x_im)) / 4096.0;
        if (gain > largest) largest = gain;
      end
    end
    $display("%s: %0d floors, %0d unresolved%s, largest |x| of a resolved user %.3f", label,
             floors, found, marks, largest);
  endtask

  // user 1 equal to user 0, user 2 independent; user 1's pivot floors up to N0 = 256, and at
  // 1016 the loading keeps it near 2 N0
  task automatic check_equal_pair(input int unsigned noise_var, input int trial);
    shortint hr[Antennas][MaxUsers], hi[Antennas][MaxUsers];
    int floored[$];
    foreach (hr[b, u]) begin
      hr[b][u] = (u < 3) ? to_s16(gauss() * 362.0) : 16'sd0;
      hi[b][u] = (u < 3) ? to_s16(gauss() * 362.0) : 16'sd0;
    end
    for (int b = 0; b < Antennas; b++) begin
      hr[b][1] = hr[b][0];
      hi[b][1] = hi[b][0];
    end
    if (noise_var < 1016) floored.push_back(1);
    check_unresolved($sformatf("equal pair, N0 %0d, trial %0d", noise_var, trial), 3, 3, noise_var,
                     hr, hi, floored, 1'b0);
  endtask

  // two line-of-sight users 1e-4 apart in sin(angle), with two others
  task automatic check_close_pair(input int trial);
    shortint hr[Antennas][MaxUsers], hi[Antennas][MaxUsers];
    int floored[$];
    real sine = 1.7 * uniform() - 0.85;
    foreach (hr[b, u]) begin
      hr[b][u] = 0;
      hi[b][u] = 0;
    end
    los_column(0, sine, NoiseVarClose, hr, hi);
    los_column(1, sine + 1e-4, NoiseVarClose, hr, hi);
    los_column(2, 1.7 * uniform() - 0.85, NoiseVarClose, hr, hi);
    los_column(3, 1.7 * uniform() - 0.85, NoiseVarClose, hr, hi);
    check_unresolved($sformatf("close line-of-sight pair, trial %0d", trial), 4, 4, NoiseVarClose,
                     hr, hi, floored, 1'b0);
  endtask

  // Every slot a user at 30 dB, Rayleigh or line of sight, and no user may be unresolved. The
  // line-of-sight users keep half a beam apart in sin(angle), because a closer pair can leave a
  // user unresolved.
  task automatic check_ordinary(input bit los, input int trial);
    shortint hr[Antennas][MaxUsers], hi[Antennas][MaxUsers];
    int  floored[$];
    real sines  [$];
    string kind, label;
    for (int u = 0; u < MaxUsers; u++) begin
      if (los) begin
        real sine;
        bit  near;
        do begin
          sine = 1.7 * uniform() - 0.85;
          near = 1'b0;
          foreach (sines[i]) if (abs_real(sine - sines[i]) < 1.0 / 64.0) near = 1'b1;
        end while (near);
        sines.push_back(sine);
        los_column(u, sine, NoiseVar30dB, hr, hi);
      end else begin
        for (int b = 0; b < Antennas; b++) begin
          hr[b][u] = to_s16(gauss() * 362.0);
          hi[b][u] = to_s16(gauss() * 362.0);
        end
      end
    end
    kind  = los ? "line-of-sight" : "Rayleigh";
    label = $sformatf("ordinary %0s set of %0d users, trial %0d", kind, MaxUsers, trial);
    check_unresolved(label, MaxUsers, MaxUsers, NoiseVar30dB, hr, hi, floored, 1'b1);
  endtask

  // every u16 input of the reciprocal against the bound of the specification
  task automatic check_recip();
    real worst = 0.0;
    for (int x = 1; x < 65536; x++) begin
      longint refined;
      int shift;
      int expected_shift = msb(longint'(x));
      real expected, err;
      model.recip(longint'(x), refined, shift);
      expected = $pow(2.0, real'(expected_shift + 7)) * 65536.0 / real'(x);
      err = abs_real(real'(refined) - expected) / expected;
      if (err > worst) worst = err;
      if (err >= RecipTolerance || refined >= (longint'(1) << 24) || shift != expected_shift) begin
        $error("recip(%0d) = (%0d, %0d), expected %f", x, refined, shift, expected);
        errors++;
      end
    end
    $display("largest recip relative error %e", worst);
  endtask

  task automatic check_rsqrt();
    real worst = 0.0;
    for (int p = 6; p <= 22; p++) begin
      for (int step = 0; step < 200; step++) begin
        longint d = (longint'(1) << p) + longint'($urandom) % (longint'(1) << p);
        longint r;
        real expected, err;
        if (step == 0) d = longint'(1) << p;
        if (step == 1) d = (longint'(1) << (p + 1)) - 1;
        r = model.rsqrt(d);
        expected = 1.0 / $sqrt(real'(d) / 1048576.0);
        err = (real'(r) / 131072.0 - expected) / expected;
        if (err < 0) err = -err;
        if (err > worst) worst = err;
        if (err > RsqrtTolerance || r >= (longint'(1) << 25)) begin
          $error("rsqrt(%0d) = %0d, expected %f LSB", d, r, expected * 131072.0);
          errors++;
        end
      end
    end
    $display("largest rsqrt relative error %e", worst);
  endtask

  // random channel at the nominal level, W against double-precision LMMSE
  // columns from `users` on are interference vectors, which get W entries but no terms
  task automatic check_channel(input int users, input int columns, input int unsigned noise_var,
                               input string label, inout real worst_w, inout real worst_irc);
    shortint hr[Antennas][MaxUsers], hi[Antennas][MaxUsers];
    shortint wr[Antennas][MaxUsers], wi[Antennas][MaxUsers];
    real hr_real[Antennas][MaxUsers], hi_real[Antennas][MaxUsers];
    real ref_wr[MaxUsers][Antennas], ref_wi[MaxUsers][Antennas];
    int unsigned inv_bias[MaxUsers], sinr[MaxUsers];
    int sat, floors;
    real err_energy = 0.0;
    real ref_energy = 0.0;
    real rel;

    foreach (hr[b, u]) begin
      if (u < columns) begin
        hr[b][u] = to_s16(gauss() * 512.0 / $sqrt(2.0));
        hi[b][u] = to_s16(gauss() * 512.0 / $sqrt(2.0));
      end else begin
        hr[b][u] = 0;
        hi[b][u] = 0;
      end
      hr_real[b][u] = real'(hr[b][u]) / 32768.0;
      hi_real[b][u] = real'(hi[b][u]) / 32768.0;
    end
    model.bpu(users, columns, noise_var, hr, hi, wr, wi, inv_bias, sinr, sat, floors);
    lmmse(columns, hr_real, hi_real, real'(noise_var) / 1073741824.0, ref_wr, ref_wi);

    for (int u = 0; u < MaxUsers; u++) begin
      for (int b = 0; b < Antennas; b++) begin
        real got_re = real'(wr[b][u]) / 256.0;
        real got_im = real'(wi[b][u]) / 256.0;
        err_energy += (got_re - ref_wr[u][b]) ** 2 + (got_im - ref_wi[u][b]) ** 2;
        ref_energy += ref_wr[u][b] ** 2 + ref_wi[u][b] ** 2;
        if (u >= columns && (wr[b][u] != 0 || wi[b][u] != 0)) begin
          $error("%s: padded user %0d has W entry at antenna %0d", label, u, b);
          errors++;
        end
      end
    end
    rel = $sqrt(err_energy / ref_energy);
    if (rel > worst_w) worst_w = rel;
    if (rel > WTolerance) begin
      $error("%s: W relative error %e above %e", label, rel, WTolerance);
      errors++;
    end

    // the users' columns against the IRC filter in its covariance form
    if (columns > users) begin
      real irc_wr[MaxUsers][Antennas], irc_wi[MaxUsers][Antennas];
      real irc_error = 0.0;
      real irc_energy = 0.0;
      irc_filter(users, columns, hr_real, hi_real, real'(noise_var) / 1073741824.0, irc_wr, irc_wi);
      for (int u = 0; u < users; u++) begin
        for (int b = 0; b < Antennas; b++) begin
          irc_error += (real'(wr[b][u]) / 256.0 - irc_wr[u][b]) ** 2 +
              (real'(wi[b][u]) / 256.0 - irc_wi[u][b]) ** 2;
          irc_energy += irc_wr[u][b] ** 2 + irc_wi[u][b] ** 2;
        end
      end
      rel = $sqrt(irc_error / irc_energy);
      if (rel > worst_irc) worst_irc = rel;
      if (rel > WTolerance) begin
        $error("%s: users' W relative error %e from the IRC filter, above %e", label, rel,
               WTolerance);
        errors++;
      end
    end
    if (floors != 0) begin
      $error("%s: %0d floored pivots on a regular channel", label, floors);
      errors++;
    end

    // on a regular channel only the inverse bias can clip, and the SINR term never does
    begin
      int clipped_inv = 0;
      for (int u = 0; u < users; u++) if (inv_bias[u] == 65535) clipped_inv++;
      if (sat != clipped_inv) begin
        $error("%s: %0d saturations with %0d clipped inverse bias terms", label, sat, clipped_inv);
        errors++;
      end
      for (int u = 0; u < users; u++) begin
        if (sinr[u] >= (32'(1) << SinrBits)) begin
          $error("%s: user %0d sinr %0d exceeds %0d bits", label, u, sinr[u], SinrBits);
          errors++;
        end
      end
    end

    // terms against the double-precision mu of the W the unit produced
    for (int u = 0; u < MaxUsers; u++) begin
      real mu = 0.0;
      real mu_slack = 1.0 / 65536.0;
      real expected_inv_low, expected_inv_high, expected_sinr_low, expected_sinr_high;
      real mu_low, mu_high;
      if (u >= users) begin
        if (inv_bias[u] != 0 || sinr[u] != 0) begin
          $error("%s: padded user %0d has terms", label, u);
          errors++;
        end
        continue;
      end
      for (int b = 0; b < Antennas; b++) begin
        int  ew = vp_exponent(int'(wr[b][u]), int'(wi[b][u]));
        int  eh = vp_exponent(int'(hr[b][u]), int'(hi[b][u]));
        real w_abs = $sqrt(real'(wr[b][u]) ** 2 + real'(wi[b][u]) ** 2);
        real h_abs = $sqrt(real'(hr[b][u]) ** 2 + real'(hi[b][u]) ** 2);
        real w_loss = $sqrt(2.0) * real'((1 << ew) - 1);
        real h_loss = $sqrt(2.0) * real'((1 << eh) - 1);
        mu += (real'(wr[b][u]) * real'(hr[b][u]) - real'(wi[b][u]) * real'(hi[b][u])) / 8388608.0;
        mu_slack += (w_loss * h_abs + w_abs * h_loss + w_loss * h_loss) / 8388608.0;
      end
      mu_low  = mu - mu_slack;
      mu_high = mu + mu_slack;
      // the unit clamps mu to [2^-16, 1 - 2^-16], and the quantized W can put the sum past 1
      if (mu_high > 65535.0 / 65536.0) mu_high = 65535.0 / 65536.0;
      if (mu_low < 1.0 / 65536.0) mu_low = 1.0 / 65536.0;
      if (mu_low > mu_high) mu_low = mu_high;
      expected_inv_low  = 4096.0 / mu_high * (1.0 - RecipTolerance) - 0.5;
      expected_inv_high = 4096.0 / mu_low * (1.0 + RecipTolerance) + 0.5;
      if (expected_inv_high > 65535.0) expected_inv_high = 65535.0;
      if (expected_inv_low > 65535.0) expected_inv_low = 65535.0;
      if (real'(inv_bias[u]) < expected_inv_low || real'(inv_bias[u]) > expected_inv_high) begin
        $error("%s: user %0d inv_bias %0d outside [%f, %f] (mu %f)", label, u, inv_bias[u],
               expected_inv_low, expected_inv_high, mu);
        errors++;
      end
      expected_sinr_low  = 64.0 * mu_low / (1.0 - mu_low) * (1.0 - RecipTolerance) - 0.5;
      expected_sinr_high = 64.0 * mu_high / (1.0 - mu_high) * (1.0 + RecipTolerance) + 0.5;
      if (real'(sinr[u]) < expected_sinr_low || real'(sinr[u]) > expected_sinr_high) begin
        $error("%s: user %0d sinr %0d outside [%f, %f] (mu %f)", label, u, sinr[u],
               expected_sinr_low, expected_sinr_high, mu);
        errors++;
      end
    end
  endtask

  // two users on identical columns with zero noise variance
  task automatic check_rank_deficient(input int users, input int first, input int second);
    shortint hr[Antennas][MaxUsers], hi[Antennas][MaxUsers];
    shortint wr[Antennas][MaxUsers], wi[Antennas][MaxUsers];
    int unsigned inv_bias[MaxUsers], sinr[MaxUsers];
    int sat, floors;
    foreach (hr[b, u]) begin
      hr[b][u] = (u < users) ? to_s16(gauss() * 362.0) : 16'sd0;
      hi[b][u] = (u < users) ? to_s16(gauss() * 362.0) : 16'sd0;
    end
    for (int b = 0; b < Antennas; b++) begin
      hr[b][second] = hr[b][first];
      hi[b][second] = hi[b][first];
    end
    model.bpu(users, users, 0, hr, hi, wr, wi, inv_bias, sinr, sat, floors);
    if (floors != 1) begin
      $error("rank-deficient %0d users: %0d floored pivots, expected 1", users, floors);
      errors++;
    end
    if (!model.last_unresolved[second] || sinr[second] != 0) begin
      $error("rank-deficient %0d users: floored user %0d marked %0d with sinr %0d", users, second,
             model.last_unresolved[second], sinr[second]);
      errors++;
    end
    for (int j = 0; j < MaxUsers; j++) begin
      if (model.last_pivot[j] < 64 || model.last_r[j] <= 0 ||
          model.last_r[j] > (longint'(1) << 24)) begin
        $error("rank-deficient %0d users: pivot %0d is %0d with r %0d", users, j,
               model.last_pivot[j], model.last_r[j]);
        errors++;
      end
    end
    for (int u = users; u < MaxUsers; u++) begin
      for (int b = 0; b < Antennas; b++) begin
        if (wr[b][u] != 0 || wi[b][u] != 0) begin
          $error("rank-deficient %0d users: padded user %0d has W entries", users, u);
          errors++;
          break;
        end
      end
      if (inv_bias[u] != 0 || sinr[u] != 0) begin
        $error("rank-deficient %0d users: padded user %0d has terms", users, u);
        errors++;
      end
    end
    $display("rank-deficient %0d users (%0d = %0d): pivot %0d r %0d, %0d saturations", users,
             first, second, model.last_pivot[second], model.last_r[second], sat);
  endtask

  // a lone user with a zero channel has the pivot N0 / 16, floored below 2^6
  task automatic check_pivot_floor(input int unsigned noise_var, input int expected_floors);
    shortint hr[Antennas][MaxUsers], hi[Antennas][MaxUsers];
    shortint wr[Antennas][MaxUsers], wi[Antennas][MaxUsers];
    int unsigned inv_bias[MaxUsers], sinr[MaxUsers];
    int sat, floors;
    foreach (hr[b, u]) begin
      hr[b][u] = 0;
      hi[b][u] = 0;
    end
    model.bpu(1, 1, noise_var, hr, hi, wr, wi, inv_bias, sinr, sat, floors);
    if (floors != expected_floors || model.last_pivot[0] < 64) begin
      $error("zero channel with N0 %0d: %0d floored pivots, pivot %0d", noise_var, floors,
             model.last_pivot[0]);
      errors++;
    end
    // mu is 0 and raised to 2^-16 without an event, so only the inverse bias clips
    if (inv_bias[0] != 65535 || sinr[0] != 0 || sat != 1) begin
      $error("zero channel with N0 %0d: inv_bias %0d sinr %0d with %0d saturations", noise_var,
             inv_bias[0], sinr[0], sat);
      errors++;
    end
    foreach (wr[b, u]) begin
      if (wr[b][u] != 0 || wi[b][u] != 0) begin
        $error("zero channel with N0 %0d: W[%0d][%0d] not zero", noise_var, b, u);
        errors++;
      end
    end
  endtask

  // every slot's pivot floored no lower than 2^6 and its rsqrt finite and positive
  function automatic int check_pivots(string label);
    int bad = 0;
    for (int j = 0; j < MaxUsers; j++) begin
      if (model.last_pivot[j] < 64 || model.last_r[j] <= 0 ||
          model.last_r[j] > (longint'(1) << 24)) begin
        $error("%s: pivot %0d is %0d with r %0d", label, j, model.last_pivot[j], model.last_r[j]);
        bad++;
      end
    end
    return bad;
  endfunction

  // W entries of padded slots and terms of every column that is not a user
  function automatic int check_padding(
      string label, int users, int columns, shortint wr[Antennas][MaxUsers],
      shortint wi[Antennas][MaxUsers], int unsigned inv_bias[MaxUsers],
      int unsigned sinr[MaxUsers]);
    int bad = 0;
    for (int u = users; u < MaxUsers; u++) begin
      if (inv_bias[u] != 0 || sinr[u] != 0) begin
        $error("%s: column %0d has terms", label, u);
        bad++;
      end
      if (u < columns) continue;
      for (int b = 0; b < Antennas; b++) begin
        if (wr[b][u] != 0 || wi[b][u] != 0) begin
          $error("%s: padded slot %0d has W entries", label, u);
          bad++;
          break;
        end
      end
    end
    return bad;
  endfunction

  // an interference vector equal to a column before it, with zero noise variance
  task automatic check_irc_rank_deficient(input int users, input int columns, input int first,
                                          input int second);
    shortint hr[Antennas][MaxUsers], hi[Antennas][MaxUsers];
    shortint wr[Antennas][MaxUsers], wi[Antennas][MaxUsers];
    int unsigned inv_bias[MaxUsers], sinr[MaxUsers];
    int sat, floors;
    string label = $sformatf(
        "%0d users, %0d columns, column %0d = %0d", users, columns, second, first
    );
    foreach (hr[b, u]) begin
      hr[b][u] = (u < columns) ? to_s16(gauss() * 362.0) : 16'sd0;
      hi[b][u] = (u < columns) ? to_s16(gauss() * 362.0) : 16'sd0;
    end
    for (int b = 0; b < Antennas; b++) begin
      hr[b][second] = hr[b][first];
      hi[b][second] = hi[b][first];
    end
    model.bpu(users, columns, 0, hr, hi, wr, wi, inv_bias, sinr, sat, floors);
    if (floors != 1) begin
      $error("%s: %0d floored pivots, expected 1", label, floors);
      errors++;
    end
    if (model.last_pivot[second] != 64) begin
      $error("%s: pivot of column %0d is %0d, not the floor", label, second,
             model.last_pivot[second]);
      errors++;
    end
    errors += check_pivots(label);
    errors += check_padding(label, users, columns, wr, wi, inv_bias, sinr);
    $display("%s: pivot %0d r %0d, %0d saturations", label, model.last_pivot[second],
             model.last_r[second], sat);
  endtask

  // All-zero interference vectors leave the users' W, terms and saturations of the same
  // users without them, and each zero column has the pivot N0 / 16.
  task automatic check_zero_vectors(input int users, input int columns,
                                    input int unsigned noise_var);
    shortint hr[Antennas][MaxUsers], hi[Antennas][MaxUsers];
    shortint wr[Antennas][MaxUsers], wi[Antennas][MaxUsers];
    shortint plain_wr[Antennas][MaxUsers], plain_wi[Antennas][MaxUsers];
    int unsigned inv_bias[MaxUsers], sinr[MaxUsers], plain_inv[MaxUsers], plain_sinr[MaxUsers];
    int sat, floors, plain_sat, plain_floors;
    longint pivot = (longint'(noise_var) + 8) >>> 4;
    int expected_floors = (pivot < 64) ? columns - users : 0;
    string label = $sformatf(
        "%0d users, %0d zero vectors, N0 %0d", users, columns - users, noise_var
    );
    foreach (hr[b, u]) begin
      hr[b][u] = (u < users) ? to_s16(gauss() * 362.0) : 16'sd0;
      hi[b][u] = (u < users) ? to_s16(gauss() * 362.0) : 16'sd0;
    end
    model.bpu(users, users, noise_var, hr, hi, plain_wr, plain_wi, plain_inv, plain_sinr, plain_sat,
              plain_floors);
    model.bpu(users, columns, noise_var, hr, hi, wr, wi, inv_bias, sinr, sat, floors);
    if (sat != plain_sat || floors != plain_floors + expected_floors) begin
      $error("%s: %0d saturations and %0d floors, expected %0d and %0d", label, sat, floors,
             plain_sat, plain_floors + expected_floors);
      errors++;
    end
    for (int u = users; u < columns; u++) begin
      longint expected_pivot = (pivot < 64) ? 64 : pivot;
      if (model.last_pivot[u] != expected_pivot) begin
        $error("%s: pivot of zero column %0d is %0d, expected %0d", label, u, model.last_pivot[u],
               expected_pivot);
        errors++;
      end
    end
    for (int u = 0; u < MaxUsers; u++) begin
      if (inv_bias[u] != plain_inv[u] || sinr[u] != plain_sinr[u]) begin
        $error("%s: user %0d terms %0d %0d, without the vectors %0d %0d", label, u, inv_bias[u],
               sinr[u], plain_inv[u], plain_sinr[u]);
        errors++;
      end
      for (int b = 0; b < Antennas; b++) begin
        if (wr[b][u] != plain_wr[b][u] || wi[b][u] != plain_wi[b][u]) begin
          $error("%s: W[%0d][%0d] differs from the run without the vectors", label, b, u);
          errors++;
          break;
        end
      end
    end
    errors += check_pivots(label);
  endtask

  // Interferers `above_db` over a user's power. Every Gram diagonal past the s24 range of the
  // array must be counted, and the pivots stay finite.
  task automatic check_strong_interferers(input int users, input int columns, input real above_db);
    shortint hr[Antennas][MaxUsers], hi[Antennas][MaxUsers];
    shortint wr[Antennas][MaxUsers], wi[Antennas][MaxUsers];
    int unsigned inv_bias[MaxUsers], sinr[MaxUsers];
    int sat, floors;
    int clipped = 0;
    real gain = $pow(10.0, above_db / 20.0);
    string label = $sformatf(
        "%0d users, %0d interferers %0.0f dB above", users, columns - users, above_db
    );
    foreach (hr[b, u]) begin
      real rms = (u < users) ? 362.0 : 362.0 * gain;
      hr[b][u] = (u < columns) ? to_s16(gauss() * rms) : 16'sd0;
      hi[b][u] = (u < columns) ? to_s16(gauss() * rms) : 16'sd0;
    end
    for (int u = 0; u < columns; u++) begin
      longint diagonal = NoiseVar30dB;
      for (int b = 0; b < Antennas; b++)
      diagonal += longint'(hr[b][u]) * hr[b][u] + longint'(hi[b][u]) * hi[b][u];
      if (((diagonal + 8) >>> 4) >= (longint'(1) << 23)) clipped++;
    end
    model.bpu(users, columns, NoiseVar30dB, hr, hi, wr, wi, inv_bias, sinr, sat, floors);
    if (sat < clipped) begin
      $error("%s: %0d saturations, below the %0d clipped diagonals", label, sat, clipped);
      errors++;
    end
    errors += check_pivots(label);
    errors += check_padding(label, users, columns, wr, wi, inv_bias, sinr);
    $display("%s: %0d clipped diagonals, %0d saturations, %0d floors", label, clipped, sat, floors);
  endtask

  task automatic run();
    real worst_w = 0.0;
    real worst_irc = 0.0;
    seed_random();
    model = new(1'b0);
    check_rsqrt();
    check_recip();

    for (int level = 0; level < Levels; level++) begin
      // N0 = 2^-12 / SNR, with LSB 2^-30
      int unsigned noise_var = 32'($rtoi($floor(262144.0 / $pow(10.0, SnrDb[level] / 10.0) + 0.5)));
      for (int trial = 0; trial < TrialsPerLevel; trial++) begin
        int users = (trial % 4 == 0) ? MaxUsers : random_range(1, MaxUsers);
        check_channel(users, users, noise_var, $sformatf(
                      "%0.0f dB trial %0d users %0d", SnrDb[level], trial, users), worst_w,
                      worst_irc);
      end
    end
    $display("largest W relative error %e", worst_w);

    check_pivot_floor(0, 1);
    check_pivot_floor(1015, 1);
    check_pivot_floor(1016, 0);
    check_pivot_floor(1024, 0);
    check_rank_deficient(2, 0, 1);
    check_rank_deficient(8, 3, 5);
    check_rank_deficient(5, 0, 4);
    if (MaxUsers > 8) begin
      check_rank_deficient(MaxUsers, 9, 14);
      check_rank_deficient(11, 2, 10);
    end


    // interference vectors, after every check above so that its random sequence is kept
    worst_w = 0.0;
    for (int trial = 0; trial < TrialsPerLevel; trial++) begin
      int columns = (trial % 3 == 2) ? random_range(2, MaxUsers) : MaxUsers;
      int users = random_range(1, columns - 1);
      int unsigned noise_var = (trial % 2 == 0) ? NoiseVar30dB : 26214;
      check_channel(users, columns, noise_var, $sformatf(
                    "N0 %0d trial %0d users %0d columns %0d", noise_var, trial, users, columns),
                    worst_w, worst_irc);
    end
    $display("largest W relative error with interference vectors %e", worst_w);
    $display("largest relative error of the users' W from the IRC filter %e", worst_irc);
    check_irc_rank_deficient(MaxUsers - 2, MaxUsers, 2, MaxUsers - 1);
    check_irc_rank_deficient(1, 2, 0, 1);
    check_irc_rank_deficient(MaxUsers - 3, MaxUsers, MaxUsers - 2, MaxUsers - 1);
    check_irc_rank_deficient(MaxUsers / 2, MaxUsers / 2 + 2, 0, MaxUsers / 2 + 1);
    check_zero_vectors(MaxUsers - 2, MaxUsers, 0);
    check_zero_vectors(MaxUsers - 2, MaxUsers, NoiseVar30dB);
    check_zero_vectors(MaxUsers / 2, MaxUsers, 1015);
    check_zero_vectors(MaxUsers / 2, MaxUsers, 1016);
    check_zero_vectors(1, 3, NoiseVar30dB);
    check_strong_interferers(MaxUsers - 2, MaxUsers, 10.0);
    check_strong_interferers(MaxUsers / 2, MaxUsers, 10.0);
    check_strong_interferers(MaxUsers - 2, MaxUsers, 20.0);

    // unresolved users, after every check above so that its random sequence is kept
    for (int trial = 0; trial < 3; trial++) begin
      check_equal_pair(0, trial);
      check_equal_pair(256, trial);
      check_equal_pair(1016, trial);
      check_close_pair(trial);
      check_ordinary(1'b0, trial);
      check_ordinary(1'b1, trial);
    end
    foreach (test_held[t]) begin
      $display("test %0d of an unresolved user held for %0d users", t + 1, test_held[t]);
      if (test_held[t] == 0) begin
        $error("test %0d of an unresolved user never held", t + 1);
        errors++;
      end
    end

    finish_test(errors);
  endtask

  initial run();

endmodule
