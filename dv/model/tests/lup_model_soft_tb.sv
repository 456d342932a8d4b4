module lup_model_soft_tb;

  import lup_dv_pkg::lup_mem_image;
  import lup_dv_pkg::lup_job_desc;
  import lup_dv_pkg::DescBytes;
  import lup_dv_pkg::VectorBytes;
  import lup_dv_pkg::OptionSoftInput;
  import lup_dv_pkg::PriorHeaderSize;
  import lup_dv_pkg::PriorWordBytes;
  import lup_model_pkg::*;
  import lup_model_test_pkg::*;

  localparam real EntryRms = 512.0;
  localparam int unsigned NoiseVar30dB = 262;

  // an antenna SNR of -3 dB, which leaves most LLRs of the users below saturation
  localparam int unsigned NoiseVarLow = 524288;
  localparam longint unsigned AddressLimit = 64'(1) << 48;
  localparam longint unsigned DescAddr = 64'h0000_0400_0000_0080;
  localparam int Mixed[8] = '{2, 4, 6, 8, 8, 6, 4, 2};

  // values of the soft mapper constants table of the number format specification
  localparam longint SpecNq[4] = '{46341, 41449, 40450, 40211};
  localparam longint SpecVq[4] = '{32768, 26214, 24966, 24672};

  // N0 of the close line-of-sight pair, 35 dB below the nominal entry power
  localparam int unsigned NoiseVarClose = 83;

  lup_ref_model model;
  lup_ref_model plain_build;
  int errors = 0;

  // users found by tests 1, 2 and 4 of an unresolved user over the run
  int test_held[3] = '{0, 0, 0};

  function automatic void fail(string text);
    $error("%s", text);
    errors++;
  endfunction

  function automatic void expect_value(string label, longint value, longint expected);
    if (value != expected) fail($sformatf("%s: %0d, expected %0d", label, value, expected));
  endfunction

  function automatic void expect_near(string label, real value, real expected, real tolerance);
    if (abs_real(value - expected) > tolerance)
      fail($sformatf("%s: %g, expected %g within %g", label, value, expected, tolerance));
  endfunction

  // random channel rows at the nominal level, columns from `first` to `columns` - 1
  function automatic void draw_rows(input int columns, output shortint hr[Antennas][MaxUsers],
                                    output shortint hi[Antennas][MaxUsers]);
    foreach (hr[b, c]) begin
      hr[b][c] = (c < columns) ? to_s16(gauss() * EntryRms / $sqrt(2.0)) : 0;
      hi[b][c] = (c < columns) ? to_s16(gauss() * EntryRms / $sqrt(2.0)) : 0;
    end
  endfunction

  function automatic void fill_qm(input int users, output int qm[MaxUsers]);
    foreach (qm[u]) qm[u] = (u < users) ? Mixed[u%8] : 0;
  endfunction

  // tables and constants

  task automatic check_tables();
    for (int m = 0; m < 4; m++) begin
      expect_value($sformatf("N_Q of modulation %0d", m), model.n_q[m], SpecNq[m]);
      expect_value($sformatf("V_Q of modulation %0d", m), model.v_q[m], SpecVq[m]);
    end
    expect_value("TANH[0]", model.tanh_table[0], 0);
    expect_value("SECH[0]", model.sech_table[0], 4096);
    if (model.tanh_table[38] >= 4096) fail("TANH[38] reaches 4096");
    for (int i = 39; i < SoftTableEntries; i++)
    expect_value($sformatf("TANH[%0d]", i), model.tanh_table[i], 4096);
    if (model.sech_table[41] == 0) fail("SECH[41] is zero");
    for (int i = 42; i < SoftTableEntries; i++)
    expect_value($sformatf("SECH[%0d]", i), model.sech_table[i], 0);
  endtask

  // soft mapper

  // Mean and variance of one symbol from its bit probabilities, over every point of the
  // constellation, in unit power.
  function automatic void exact_moments(input int qm, input byte prior[MaxBitsPerSymbol],
                                        output real mean_re, output real mean_im,
                                        output real variance);
    real second = 0.0;
    mean_re = 0.0;
    mean_im = 0.0;
    for (int symbol_bits = 0; symbol_bits < (1 << qm); symbol_bits++) begin
      real probability = 1.0;
      real re, im;
      for (int q = 0; q < qm; q++) begin
        real zero = 1.0 / (1.0 + $exp(-real'(prior[q]) / 4.0));
        probability *= symbol_bits[q] ? 1.0 - zero : zero;
      end
      nr_point(qm, symbol_bits, re, im);
      mean_re += probability * re;
      mean_im += probability * im;
      second += probability * (re * re + im * im);
    end
    variance = second - mean_re * mean_re - mean_im * mean_im;
  endfunction

  task automatic check_soft_map();
    int orders[4] = '{2, 4, 6, 8};
    foreach (orders[i]) begin
      int qm = orders[i];
      byte prior[MaxBitsPerSymbol];
      shortint xh_re, xh_im;
      int unsigned e;

      // zero priors: xh = 0 and e = 1.0 exactly
      foreach (prior[q]) prior[q] = 0;
      model.soft_map(qm, prior, xh_re, xh_im, e);
      expect_value($sformatf("Q %0d zero priors xh re", qm), xh_re, 0);
      expect_value($sformatf("Q %0d zero priors xh im", qm), xh_im, 0);
      expect_value($sformatf("Q %0d zero priors e", qm), e, 16384);

      // priors of 42 or more: the constellation point and e = 0
      for (int symbol_bits = 0; symbol_bits < (1 << qm); symbol_bits++) begin
        int magnitudes[4] = '{42, 77, 127, 128};
        real re, im;
        nr_point(qm, symbol_bits, re, im);
        foreach (magnitudes[j]) begin
          int magnitude = magnitudes[j];
          for (int q = 0; q < MaxBitsPerSymbol; q++) begin
            if (q >= qm) prior[q] = 0;
            else if (symbol_bits[q]) prior[q] = byte'(-magnitude);
            else prior[q] = byte'((magnitude > 127) ? 127 : magnitude);
          end
          model.soft_map(qm, prior, xh_re, xh_im, e);
          expect_value($sformatf("Q %0d bits %0d prior %0d e", qm, symbol_bits, magnitude), e, 0);
          expect_near($sformatf("Q %0d bits %0d prior %0d xh re", qm, symbol_bits, magnitude),
                      real'(xh_re), re * 16384.0, 1.0);
          expect_near($sformatf("Q %0d bits %0d prior %0d xh im", qm, symbol_bits, magnitude),
                      real'(xh_im), im * 16384.0, 1.0);
        end
      end

      // random priors against the exact moments of independent bits; the tables' rounding of
      // 2^-13 in each bit's mean and variance allows 0.002 in unit power
      for (int n = 0; n < 400; n++) begin
        real mean_re, mean_im, variance;
        for (int q = 0; q < MaxBitsPerSymbol; q++)
        prior[q] = (q < qm) ? byte'(random_range(-60, 60)) : 0;
        model.soft_map(qm, prior, xh_re, xh_im, e);
        exact_moments(qm, prior, mean_re, mean_im, variance);
        expect_near($sformatf("Q %0d random %0d xh re", qm, n), real'(xh_re) / 16384.0, mean_re,
                    0.002);
        expect_near($sformatf("Q %0d random %0d xh im", qm, n), real'(xh_im) / 16384.0, mean_im,
                    0.002);
        expect_near($sformatf("Q %0d random %0d e", qm, n), real'(e) / 16384.0, variance, 0.002);
      end
    end
  endtask

  // per-element SINR

  task automatic check_element_sinr();
    expect_value("npi of zero", model.element_sinr(40000, 0), TermMax22);
    expect_value("npi of one", model.element_sinr(65535, 1), TermMax22);

    // mu^2 / npi with npi in LSB 2^-38 and the result in LSB 2^-6; the reciprocal's relative
    // error is below 2^-16, its truncation of npi below 2^-15, and the rounding of mu Tn adds
    // up to 2^-7 / mu
    for (int n = 0; n < 2000; n++) begin
      longint mu = longint'(random_range(1, 65535));
      longint npi = longint'(($urandom & 32'h7fff_ffff) | 1) <<< random_range(0, 19);
      real expected;
      int unsigned sinr;
      expected = (real'(mu) / 65536.0) ** 2 / (real'(npi) / 2.0 ** 38) * 64.0;
      sinr = model.element_sinr(mu, npi);
      if (expected >= real'(TermMax22)) expect_value($sformatf("clamped sinr %0d", n), sinr, TermMax22);
      else
        expect_near($sformatf("sinr of mu %0d npi %0d", mu, npi), real'(sinr), expected,
                    expected * (2.0 ** -12 + 2.0 ** -7 / real'(mu)) + 1.0);
    end
  endtask

  // basepoint unit

  task automatic check_unit_shift();
    expect_value("k of 0", model.unit_shift(0), 0);
    expect_value("k of N0 at 30 dB", model.unit_shift(262), 5);
    expect_value("k of 2^18", model.unit_shift(longint'(1) << 18), 0);
    expect_value("k of 2^19", model.unit_shift(longint'(1) << 19), -1);
    expect_value("k of 2^21", model.unit_shift(longint'(1) << 21), -2);
    expect_value("loading of r = 1.0", model.loading(NoiseVar30dB, 256), NoiseVar30dB);
    expect_value("loading of r = 2.5", model.loading(1001, 640), 2503);
  endtask

  // Effective channel of the stored filter, sum over b of W[b][u] h_b[j], in unit power
  function automatic void filter_channel(input shortint wr[Antennas][MaxUsers],
                                         input shortint wi[Antennas][MaxUsers],
                                         input shortint hr[Antennas][MaxUsers],
                                         input shortint hi[Antennas][MaxUsers], input int u,
                                         input int j, output real t_re, output real t_im);
    t_re = 0.0;
    t_im = 0.0;
    for (int b = 0; b < Antennas; b++) begin
      real w_re = real'(wr[b][u]) / 256.0;
      real w_im = real'(wi[b][u]) / 256.0;
      real h_re = real'(hr[b][j]) / 32768.0;
      real h_im = real'(hi[b][j]) / 32768.0;
      t_re += w_re * h_re - w_im * h_im;
      t_im += w_re * h_im + w_im * h_re;
    end
  endfunction

  task automatic check_bpu(input string label, input int users, input int columns,
                           input int unsigned precision[MaxUsers]);
    shortint hr[Antennas][MaxUsers], hi[Antennas][MaxUsers];
    shortint wr[Antennas][MaxUsers], wi[Antennas][MaxUsers];
    shortint pwr[Antennas][MaxUsers], pwi[Antennas][MaxUsers];
    shortint t_re[MaxUsers][MaxUsers], t_im[MaxUsers][MaxUsers];
    int unsigned inv_bias[MaxUsers], second[MaxUsers], n[MaxUsers];
    int unsigned plain_inv[MaxUsers], plain_sinr[MaxUsers];
    longint loadings[MaxUsers];
    int sat, floors, plain_sat, plain_floors;
    bit unit_precision = 1'b1;
    real n0 = real'(NoiseVar30dB) / 2.0 ** 30;

    foreach (precision[u]) if (u < users && precision[u] != PrecisionOne) unit_precision = 1'b0;
    draw_rows(columns, hr, hi);
    model.job_loadings(users, columns, NoiseVar30dB, 1'b1, precision, loadings);
    model.bpu_soft(users, columns, NoiseVar30dB, loadings, 1'b1, hr, hi, wr, wi, inv_bias, second,
                   t_re, t_im, n, sat, floors);
    model.bpu(users, columns, NoiseVar30dB, hr, hi, pwr, pwi, plain_inv, plain_sinr, plain_sat,
              plain_floors);

    // with r = 1.0 the matrix and inverse bias are those of the plain unit, and mu / (1 - mu)
    // is the plain SINR term
    if (unit_precision) begin
      int differ = 0;
      foreach (wr[b, u]) differ += int'(wr[b][u] != pwr[b][u] || wi[b][u] != pwi[b][u]);
      expect_value({label, ": W entries that differ from the plain unit"}, differ, 0);
      expect_value({label, ": floors against the plain unit"}, floors, plain_floors);
      for (int u = 0; u < users; u++) begin
        real mu = real'(second[u]) / 65536.0;
        expect_value($sformatf("%s: user %0d inv_bias", label, u), inv_bias[u], plain_inv[u]);
        expect_near($sformatf("%s: user %0d mu / (1 - mu) against the SINR term", label, u),
                    real'(plain_sinr[u]), 64.0 * mu / (1.0 - mu),
                    64.0 * mu / (1.0 - mu) * 2.0 ** -12 + 1.0);
      end
    end
    for (int u = users; u < MaxUsers; u++) begin
      expect_value($sformatf("%s: padded user %0d mu", label, u), second[u], 0);
      expect_value($sformatf("%s: padded user %0d n", label, u), n[u], 0);
    end
    if (second[0] == 0 || second[0] >= 65536) fail($sformatf("%s: mu of user 0 is %0d", label, second[0]));

    // T against the effective channel of the stored W, whose rounding of 2^-9 per part over
    // 64 antennas stays below one LSB of T; 4 LSB allowed
    for (int u = 0; u < users; u++) begin
      real noise = 0.0;
      for (int b = 0; b < Antennas; b++)
      noise += (real'(wr[b][u]) ** 2 + real'(wi[b][u]) ** 2) / 65536.0;
      noise *= n0;
      for (int j = 0; j < columns; j++) begin
        real f_re, f_im;
        if (j == u) continue;
        filter_channel(wr, wi, hr, hi, u, j, f_re, f_im);
        if (j < users) begin
          expect_near($sformatf("%s: T[%0d][%0d] re", label, u, j), real'(t_re[u][j]) / 4096.0,
                      f_re, 4.0 / 4096.0);
          expect_near($sformatf("%s: T[%0d][%0d] im", label, u, j), real'(t_im[u][j]) / 4096.0,
                      f_im, 4.0 / 4096.0);
        end else begin
          noise += f_re * f_re + f_im * f_im;
        end
      end
      for (int j = users; j < MaxUsers; j++) begin
        expect_value($sformatf("%s: T[%0d][%0d] of a column past U", label, u, j), t_re[u][j], 0);
        expect_value($sformatf("%s: T[%0d][%0d] im of a column past U", label, u, j), t_im[u][j],
                     0);
      end
      expect_value($sformatf("%s: T[%0d][%0d], the diagonal", label, u, u), t_re[u][u], 0);

      // n: the noise through the stored W and the interference columns' part
      expect_near($sformatf("%s: n[%0d]", label, u), real'(n[u]) / 2.0 ** 22, noise,
                  noise * 0.01 + 4.0 / 2.0 ** 22);
    end
    $display("%s: %0d users, %0d columns, %0d saturations, %0d floors, mu[0] %0d, n[0] %0d",
             label, users, columns, sat, floors, second[0], n[0]);
  endtask

  // The unresolved users of the last soft-input basepoint, found by the bench from the stored
  // W, the H rows and the unit columns. The model must mark the same users and give them the
  // largest noise term, and every other user the formula's. Every user's mu, inverse bias and
  // T entries are those of the formulas. `floored_users` lists the pivots that must be
  // floored, and an ordinary set must have no floor and no unresolved user.
  task automatic check_soft_terms(
      input string label, input int users, input int columns, input int unsigned noise_var,
      input shortint hr[Antennas][MaxUsers], input shortint hi[Antennas][MaxUsers],
      input shortint wr[Antennas][MaxUsers], input shortint wi[Antennas][MaxUsers],
      input int unsigned inv_bias[MaxUsers], input int unsigned mu_term[MaxUsers],
      input shortint t_re[MaxUsers][MaxUsers], input shortint t_im[MaxUsers][MaxUsers],
      input int unsigned n[MaxUsers], input int floors, input int floored_users[$],
      input bit ordinary, output bit unresolved[MaxUsers]);
    int found = 0;
    real largest = 0.0;
    string marks = "";
    if (floors != floored_users.size())
      fail($sformatf("%s: %0d floored pivots, expected %0d", label, floors, floored_users.size()));
    foreach (floored_users[i])
    if (model.last_floor_add[floored_users[i]] == 0)
      fail($sformatf("%s: pivot %0d is not floored", label, floored_users[i]));
    foreach (unresolved[u]) unresolved[u] = 1'b0;
    for (int u = 0; u < users; u++) begin
      longint mu_raw, mu, x_re, x_im, d_re, d_im, formula, limit;
      bit [127:0] total = 0;
      bit held[3];
      bench_gain(columns, u, hr, hi, wr, wi, mu_raw, x_re, x_im);
      mu = (mu_raw < 1) ? 1 : (mu_raw > 65535) ? 65535 : mu_raw;

      // the noise term's formula, before any replacement
      for (int b = 0; b < Antennas; b++)
      total += 128'(noise_var) * 128'(longint'(wr[b][u]) ** 2 + longint'(wi[b][u]) ** 2);
      for (int c = users; c < columns; c++)
      total += 128'(model.last_unit_re[c][u] ** 2 + model.last_unit_im[c][u] ** 2) << 6;
      total = (total + (128'(1) << 23)) >> 24;
      formula = (total > 128'(NoiseMax)) ? longint'(NoiseMax) : longint'(total);

      // the other columns' parts that the cancellation knows of
      d_re = x_re;
      d_im = x_im;
      for (int j = 0; j < columns; j++) begin
        longint tc_re, tc_im;
        if (j == u) continue;
        tc_re = clip_s16(round_shift(-model.last_unit_re[j][u], 8));
        tc_im = clip_s16(round_shift(-model.last_unit_im[j][u], 8));
        if (j < users && (t_re[u][j] != tc_re || t_im[u][j] != tc_im))
          fail($sformatf("%s: T[%0d][%0d] (%0d, %0d), bench (%0d, %0d)", label, u, j, t_re[u][j],
                         t_im[u][j], tc_re, tc_im));
        d_re -= tc_re;
        d_im -= tc_im;
      end
      limit = ((formula <<< 4) > (longint'(1) <<< 22)) ? formula <<< 4 : longint'(1) <<< 22;
      held[0] = model.last_floor_add[u] != 0;
      held[1] = mu_raw > 65536 + 4096;
      held[2] = d_re * d_re + d_im * d_im > limit;
      unresolved[u] = held[0] || held[1] || held[2];
      foreach (held[t]) test_held[t] += int'(held[t]);

      if (model.last_unresolved[u] != unresolved[u] || model.last_residual_re[u] != d_re ||
          model.last_residual_im[u] != d_im)
        fail($sformatf("%s: user %0d marked %0d with d (%0d, %0d), bench %0d with (%0d, %0d)",
                       label, u, model.last_unresolved[u], model.last_residual_re[u],
                       model.last_residual_im[u], unresolved[u], d_re, d_im));
      expect_value($sformatf("%s: user %0d n", label, u), n[u],
                   unresolved[u] ? longint'(NoiseMax) : formula);
      expect_value($sformatf("%s: user %0d mu", label, u), mu_term[u], mu);
      expect_value($sformatf("%s: user %0d inv_bias", label, u), inv_bias[u], bench_inv_bias(mu));
      if (held[0] && !unresolved[u]) fail($sformatf("%s: floored user %0d is resolved", label, u));
      if (ordinary && unresolved[u])
        fail($sformatf("%s: user %0d of an ordinary set is unresolved", label, u));
      if (unresolved[u]) begin
        found++;
        marks = {marks, $sformatf(" %0d (tests", u)};
        foreach (held[t]) if (held[t]) marks = {marks, $sformatf(" %0d", (t == 2) ? 4 : t + 1)};
        marks = {marks, ")"};
      end else begin
        real gain = $sqrt(real'(x_re * x_re + x_im * x_im)) / 4096.0;
        if (gain > largest) largest = gain;
      end
    end
    $display("%s: %0d floors, %0d unresolved%s, largest |x| of a resolved user %.3f", label, floors,
             found, marks, largest);
  endtask

  // one soft-input basepoint through check_soft_terms()
  task automatic check_unresolved(
      input string label, input int users, input int unsigned noise_var,
      input int unsigned precision[MaxUsers], input shortint hr[Antennas][MaxUsers],
      input shortint hi[Antennas][MaxUsers], input int floored_users[$], input bit ordinary);
    shortint wr[Antennas][MaxUsers], wi[Antennas][MaxUsers];
    shortint t_re[MaxUsers][MaxUsers], t_im[MaxUsers][MaxUsers];
    int unsigned inv_bias[MaxUsers], mu[MaxUsers], n[MaxUsers];
    longint loadings[MaxUsers];
    bit unresolved[MaxUsers];
    int sat, floors;
    model.job_loadings(users, users, noise_var, 1'b1, precision, loadings);
    model.bpu_soft(users, users, noise_var, loadings, 1'b1, hr, hi, wr, wi, inv_bias, mu, t_re,
                   t_im, n, sat, floors);
    check_soft_terms(label, users, users, noise_var, hr, hi, wr, wi, inv_bias, mu, t_re, t_im, n,
                     floors, floored_users, ordinary, unresolved);
  endtask

  // user 1 equal to user 0, user 2 independent, at r = 1.0; user 1's pivot floors up to
  // N0 = 256
  task automatic check_equal_pair(input int unsigned noise_var, input int trial);
    shortint hr[Antennas][MaxUsers], hi[Antennas][MaxUsers];
    int unsigned precision[MaxUsers];
    int floored[$];
    draw_rows(3, hr, hi);
    for (int b = 0; b < Antennas; b++) begin
      hr[b][1] = hr[b][0];
      hi[b][1] = hi[b][0];
    end
    foreach (precision[u]) precision[u] = (u < 3) ? PrecisionOne : 0;
    if (noise_var < 1016) floored.push_back(1);
    check_unresolved($sformatf("equal pair, N0 %0d, trial %0d", noise_var, trial), 3, noise_var,
                     precision, hr, hi, floored, 1'b0);
  endtask

  // two line-of-sight users 1e-4 apart in sin(angle), with two others, at r = 1.0
  task automatic check_close_pair(input int trial);
    shortint hr[Antennas][MaxUsers], hi[Antennas][MaxUsers];
    int unsigned precision[MaxUsers];
    int floored[$];
    real sine = 1.7 * uniform() - 0.85;
    draw_rows(0, hr, hi);
    los_column(0, sine, NoiseVarClose, hr, hi);
    los_column(1, sine + 1e-4, NoiseVarClose, hr, hi);
    los_column(2, 1.7 * uniform() - 0.85, NoiseVarClose, hr, hi);
    los_column(3, 1.7 * uniform() - 0.85, NoiseVarClose, hr, hi);
    foreach (precision[u]) precision[u] = (u < 4) ? PrecisionOne : 0;
    check_unresolved($sformatf("close line-of-sight pair, trial %0d", trial), 4, NoiseVarClose,
                     precision, hr, hi, floored, 1'b0);
  endtask

  // Every slot a user at 30 dB with precisions of 1 to 16, Rayleigh or line of sight, and no
  // user may be unresolved. The line-of-sight users keep half a beam apart in sin(angle).
  task automatic check_ordinary(input bit los, input int trial);
    shortint hr[Antennas][MaxUsers], hi[Antennas][MaxUsers];
    int unsigned precision[MaxUsers];
    int floored[$];
    real sines[$];
    string kind, label;
    draw_rows(MaxUsers, hr, hi);
    for (int u = 0; u < MaxUsers && los; u++) begin
      real sine;
      bit near;
      do begin
        sine = 1.7 * uniform() - 0.85;
        near = 1'b0;
        foreach (sines[i]) if (abs_real(sine - sines[i]) < 1.0 / 64.0) near = 1'b1;
      end while (near);
      sines.push_back(sine);
      los_column(u, sine, NoiseVar30dB, hr, hi);
    end
    foreach (precision[u]) precision[u] = 32'(random_range(256, 4096));
    kind = los ? "line-of-sight" : "Rayleigh";
    label = $sformatf("ordinary %0s set of %0d users, trial %0d", kind, MaxUsers, trial);
    check_unresolved(label, MaxUsers, NoiseVar30dB, precision, hr, hi, floored, 1'b1);
  endtask

  // Two users on one channel at r = 1.0: column 1's pivot is floored to 2^-14 at a noise
  // variance of zero and at 256 alike. Each column's total loading lambda (LSB 2^-24) over the
  // floored pivot gives T[0][1] = lambda[1] / 1024, which is f / 64 at zero noise, and
  // T[1][0] = lambda[0] / 1024, which is zero there. User 1 takes the largest noise term, and
  // user 0 keeps the formula's, zero at zero noise, unless the rounding of its row leaves it
  // unresolved as well.
  task automatic check_floor(input int unsigned noise_var);
    shortint hr[Antennas][MaxUsers], hi[Antennas][MaxUsers];
    shortint wr[Antennas][MaxUsers], wi[Antennas][MaxUsers];
    shortint t_re[MaxUsers][MaxUsers], t_im[MaxUsers][MaxUsers];
    int unsigned inv_bias[MaxUsers], second[MaxUsers], n[MaxUsers];
    longint loadings[MaxUsers];
    int unsigned precision[MaxUsers];
    int sat, floors;
    int floored[$] = '{1};
    bit unresolved[MaxUsers];
    string label = $sformatf("floor at N0 %0d", noise_var);
    draw_rows(2, hr, hi);
    for (int b = 0; b < Antennas; b++) begin
      hr[b][1] = hr[b][0];
      hi[b][1] = hi[b][0];
    end
    foreach (precision[u]) precision[u] = (u < 2) ? PrecisionOne : 0;
    model.job_loadings(2, 2, noise_var, 1'b1, precision, loadings);
    model.bpu_soft(2, 2, noise_var, loadings, 1'b1, hr, hi, wr, wi, inv_bias, second, t_re, t_im,
                   n, sat, floors);
    expect_value({label, ": floored pivots"}, floors, 1);
    expect_value({label, ": addition on column 0"}, model.last_floor_add[0], 0);
    expect_value({label, ": loading of column 0"}, model.last_lambda[0], noise_var);
    expect_value({label, ": loading of column 1"}, model.last_lambda[1],
                 longint'(noise_var) + 16 * model.last_floor_add[1]);
    if (model.last_floor_add[1] <= 0) fail({label, ": no addition on column 1"});
    if (noise_var == 0) expect_value({label, ": T[1][0] re"}, t_re[1][0], 0);
    expect_near({label, ": T[1][0] re"}, real'(t_re[1][0]) / 4096.0,
                real'(model.last_lambda[0]) / 1024.0, 0.01);
    expect_value({label, ": T[1][0] im"}, t_im[1][0], 0);
    expect_near({label, ": T[0][1] re"}, real'(t_re[0][1]) / 4096.0,
                real'(model.last_lambda[1]) / 1024.0, 0.01);
    expect_near({label, ": T[0][1] im"}, real'(t_im[0][1]) / 4096.0, 0.0, 16.0 / 4096.0);
    expect_value({label, ": n[1]"}, n[1], NoiseMax);
    check_soft_terms(label, 2, 2, noise_var, hr, hi, wr, wi, inv_bias, second, t_re, t_im, n,
                     floors, floored, 1'b0, unresolved);
    if (unresolved[0]) expect_value({label, ": n[0]"}, n[0], NoiseMax);
    else if (noise_var == 0) expect_value({label, ": n[0]"}, n[0], 0);
    else if (n[0] == 0 || n[0] >= NoiseMax) fail($sformatf("%s: n[0] is %0d", label, n[0]));
    $display("%s: T[0][1] %0d %0d, addition %0d, n %0d %0d, %0d saturations", label, t_re[0][1],
             t_im[0][1], model.last_floor_add[1], n[0], n[1], sat);
  endtask

  // cancellation and NPI

  task automatic check_cancel();
    shortint ta_re[MaxUsers], ta_im[MaxUsers], tb_re[MaxUsers], tb_im[MaxUsers];
    shortint t_re[MaxUsers], t_im[MaxUsers];
    shortint xh_re[MaxUsers], xh_im[MaxUsers];
    int unsigned e[MaxUsers];
    int unsigned n;
    longint cancel_re, cancel_im, npi, lone_re, lone_im, lone_npi;
    int sat;
    int users = MaxUsers;
    for (int trial = 0; trial < 50; trial++) begin
      int u = random_range(0, users - 1);
      longint sum_t = 0;
      foreach (ta_re[j]) begin
        ta_re[j] = shortint'(random_range(-20000, 20000));
        ta_im[j] = shortint'(random_range(-20000, 20000));
        tb_re[j] = shortint'(random_range(-20000, 20000));
        tb_im[j] = shortint'(random_range(-20000, 20000));
        xh_re[j] = 0;
        xh_im[j] = 0;
        e[j] = 16384;
      end

      // zero priors: no cancellation, and npi from n and every other user's T
      model.cancel_npi(users, u, ta_re, ta_im, 1000, xh_re, xh_im, e, cancel_re, cancel_im, npi,
                       sat);
      expect_value("zero priors cancel re", cancel_re, 0);
      expect_value("zero priors cancel im", cancel_im, 0);
      for (int j = 0; j < users; j++)
      if (j != u) sum_t += longint'(ta_re[j]) * ta_re[j] + longint'(ta_im[j]) * ta_im[j];
      expect_value("zero priors npi", npi, (longint'(1000) <<< 16) + (sum_t <<< 14));
      expect_value("cancellation saturations", sat, 0);

      // weights 0 and 1024 give the basepoints' own terms
      foreach (xh_re[j]) begin
        xh_re[j] = shortint'(random_range(-16384, 16384));
        xh_im[j] = shortint'(random_range(-16384, 16384));
        e[j] = 32'(random_range(0, 16384));
      end
      model.cancel_user(users, u, 0, ta_re, ta_im, 700, tb_re, tb_im, 900, xh_re, xh_im, e,
                        cancel_re, cancel_im, npi, sat);
      model.cancel_npi(users, u, ta_re, ta_im, 700, xh_re, xh_im, e, lone_re, lone_im, lone_npi,
                       sat);
      expect_value("weight 0 cancel re", cancel_re, lone_re);
      expect_value("weight 0 cancel im", cancel_im, lone_im);
      expect_value("weight 0 npi", npi, lone_npi);
      model.cancel_user(users, u, 1024, ta_re, ta_im, 700, tb_re, tb_im, 900, xh_re, xh_im, e,
                        cancel_re, cancel_im, npi, sat);
      model.cancel_npi(users, u, tb_re, tb_im, 900, xh_re, xh_im, e, lone_re, lone_im, lone_npi,
                       sat);
      expect_value("weight 1024 cancel re", cancel_re, lone_re);
      expect_value("weight 1024 cancel im", cancel_im, lone_im);
      expect_value("weight 1024 npi", npi, lone_npi);

      // the user's own soft symbol never enters
      model.cancel_npi(users, u, ta_re, ta_im, 700, xh_re, xh_im, e, lone_re, lone_im, lone_npi,
                       sat);
      xh_re[u] = -xh_re[u];
      e[u] = 16384 - e[u];
      model.cancel_npi(users, u, ta_re, ta_im, 700, xh_re, xh_im, e, cancel_re, cancel_im, npi,
                       sat);
      expect_value("own prior in cancel re", cancel_re, lone_re);
      expect_value("own prior in cancel im", cancel_im, lone_im);
      expect_value("own prior in npi", npi, lone_npi);

      // against the sum in reals, rounded once
      begin
        real sum_re = 0.0, sum_im = 0.0;
        model.interp_soft_user(307, ta_re, ta_im, 700, tb_re, tb_im, 900, t_re, t_im, n);
        model.cancel_npi(users, u, t_re, t_im, n, xh_re, xh_im, e, cancel_re, cancel_im, npi, sat);
        for (int j = 0; j < users; j++) begin
          if (j == u) continue;
          sum_re += (real'(t_re[j]) * xh_re[j] - real'(t_im[j]) * xh_im[j]) / 8192.0;
          sum_im += (real'(t_re[j]) * xh_im[j] + real'(t_im[j]) * xh_re[j]) / 8192.0;
        end
        expect_near("cancel re against reals", real'(cancel_re), sum_re, 0.5);
        expect_near("cancel im against reals", real'(cancel_im), sum_im, 0.5);
      end
    end
  endtask

  // LLR unit: xs saturates and is counted for users below U only
  task automatic check_llr_soft();
    int qm[MaxUsers];
    shortint xr[MaxUsers], xi[MaxUsers], zr[MaxUsers], zi[MaxUsers];
    shortint xs_re[MaxUsers], xs_im[MaxUsers], pzr[MaxUsers], pzi[MaxUsers];
    longint cancel_re[MaxUsers], cancel_im[MaxUsers];
    int unsigned inv_bias[MaxUsers], sinr[MaxUsers];
    byte llr[MaxUsers][MaxBitsPerSymbol], plain[MaxUsers][MaxBitsPerSymbol];
    int sat, plain_sat;
    fill_qm(2, qm);
    foreach (xr[u]) begin
      xr[u] = 30000;
      xi[u] = -30000;
      cancel_re[u] = -5000;
      cancel_im[u] = 5000;
      inv_bias[u] = 4200;
      sinr[u] = 20000;
      xs_re[u] = 32767;
      xs_im[u] = -32768;
    end
    xr[1] = 1000;
    xi[1] = 2000;
    cancel_re[1] = 1500;
    cancel_im[1] = -500;
    xs_re[1] = -500;
    xs_im[1] = 2500;
    model.llr_lane_soft(2, qm, xr, xi, cancel_re, cancel_im, inv_bias, sinr, llr, zr, zi, sat);
    model.llr_lane(2, qm, xs_re, xs_im, inv_bias, sinr, plain, pzr, pzi, plain_sat);
    expect_value("xs saturations", sat - plain_sat, 2);
    for (int u = 0; u < 2; u++) begin
      expect_value($sformatf("user %0d z re from xs", u), zr[u], pzr[u]);
      expect_value($sformatf("user %0d z im from xs", u), zi[u], pzi[u]);
      for (int q = 0; q < qm[u]; q++)
      expect_value($sformatf("user %0d LLR %0d from xs", u, q), llr[u][q], plain[u][q]);
    end
  endtask

  // descriptor checks

  function automatic lup_job_desc soft_desc(int users, bit soft_option);
    lup_job_desc d = shaped_desc(users, 0, 3, 5, 0, 36, NoiseVar30dB);
    d.h_base = 64'h0000_0100_0000_0000;
    d.y_base = 64'h0000_0200_0000_0000;
    d.y_pitch = 36 * VectorBytes;
    d.options = soft_option ? OptionSoftInput : 0;
    d.prior_base = soft_option ? 64'h0000_0500_0000_0000 : 0;
    for (int u = 0; u < MaxUsers; u++) begin
      d.qm[u] = (u < users) ? Mixed[u%8] : 0;
      d.llr_base[u] = 64'h0000_0300_0000_0000 + longint'(u) * 64'h0100_0000;
    end
    return d;
  endfunction

  function automatic void write_header(lup_mem_image mem, lup_job_desc d, int unsigned value);
    for (int i = 0; i < int'(PriorHeaderSize); i++) mem.write8(d.prior_base + 64'(i), 0);
    for (int u = 0; u < d.users; u++) mem.write16(d.prior_base + 64'(2 * u), shortint'(value));
  endfunction

  // the code of a job: the descriptor's code, or the header's when it is read
  task automatic expect_code(input lup_ref_model check_model, input lup_job_desc d, input string label,
                             input int expected, input bit header_read, input int poke = -1,
                             input int poke_value = 1, input int header_offset = -1,
                             input int unsigned precision = 256);
    lup_mem_image mem = new();
    int code;
    d.write_to(mem, DescAddr);
    if (poke >= 0) mem.write8(DescAddr + longint'(poke), 8'(poke_value));
    write_header(mem, d, precision);
    if (header_offset >= 0) mem.write8(d.prior_base + longint'(header_offset), 8'h01);
    code = check_model.job_error(mem, DescAddr);
    if (code != expected) fail($sformatf("%s: code 0x%02x, expected 0x%02x", label, code, expected));
    if (check_model.reads_header(mem, DescAddr) != header_read)
      fail($sformatf("%s: the header is %0sread", label, header_read ? "not " : ""));
  endtask

  task automatic check_descriptors();
    lup_job_desc d;
    lup_job_desc copy = new();
    byte unsigned raw[DescBytes];
    longint unsigned region;

    // field bytes
    d = soft_desc(3, 1'b1);
    d.prior_base = 64'h0000_8765_4321_0080;
    d.pack(raw);
    expect_value("options byte", raw['h07], 1);
    expect_value("prior_base byte 0x3a", raw['h3a], 'h80);
    expect_value("prior_base byte 0x3f", raw['h3f], 'h87);
    copy.unpack(raw);
    expect_value("options read back", copy.options, 1);
    expect_value("prior_base read back", copy.prior_base, d.prior_base);
    expect_value("prior region bytes", d.prior_bytes(), 128 + 3 * 3 * 3 * 128);
    expect_value("prior word of user 2, symbol 1, group 2", d.prior_word_addr(2, 1, 2),
                 d.prior_base + 128 + ((1 * 3 + 2) * 3 + 2) * 128);
    expect_value("prior of user 1, symbol 2, subcarrier 19, bit 3", d.prior_addr(1, 2, 19, 3),
                 d.prior_word_addr(1, 2, 1) + 3 * 4 + 3);

    // without soft input
    expect_code(model, soft_desc(3, 1'b0), "no option", 0, 1'b0);
    d = soft_desc(3, 1'b0);
    d.prior_base = 128;
    expect_code(model, d, "prior_base without the option", CheckPriorBase, 1'b0);
    expect_code(plain_build, d, "prior_base without the option, BUILD.SOFT = 0", CheckPriorBase,
                1'b0);
    expect_code(model, soft_desc(3, 1'b0), "prior_base byte 0x3f without the option",
                CheckPriorBase, 1'b0, 'h3f);
    d.users = 0;
    expect_code(model, d, "users before prior_base", CheckUsers, 1'b0);

    // the option and the reserved bits
    expect_code(model, soft_desc(3, 1'b1), "soft input", 0, 1'b1);
    expect_code(plain_build, soft_desc(3, 1'b1), "soft input with BUILD.SOFT = 0", CheckReserved,
                1'b0);
    expect_code(model, soft_desc(3, 1'b1), "options bit 1", CheckReserved, 1'b0, 'h07, 'h03);
    expect_code(model, soft_desc(3, 1'b0), "options bit 7", CheckReserved, 1'b0, 'h07, 'h80);
    d = soft_desc(3, 1'b1);
    d.prior_base += 64;
    expect_code(plain_build, d, "option and a misaligned prior_base, BUILD.SOFT = 0",
                CheckReserved, 1'b0);
    d.stride = 7;
    expect_code(model, d, "stride before prior_base", CheckStride, 1'b0);

    // prior_base alignment and region
    for (int offset = 1; offset < 128; offset *= 2) begin
      d = soft_desc(3, 1'b1);
      d.prior_base += longint'(offset);
      expect_code(model, d, $sformatf("prior_base off by %0d", offset), CheckPriorBase, 1'b0);
    end
    d = soft_desc(3, 1'b1);
    region = d.prior_bytes();
    d.prior_base = AddressLimit - region;
    expect_code(model, d, "prior region up to 2^48", 0, 1'b1);
    d.prior_base += 128;
    expect_code(model, d, "prior region past 2^48", CheckPriorBase, 1'b0);
    d = soft_desc(MaxUsers, 1'b1);
    d.symbols = 13;
    d.nsc = 3300;
    d.y_pitch = 3300 * VectorBytes;
    region = d.prior_bytes();
    expect_value("largest prior region", region, 128 + 13 * 207 * MaxUsers * 128);
    d.prior_base = AddressLimit - region;
    expect_code(model, d, "largest prior region up to 2^48", 0, 1'b1);
    d.prior_base += 128;
    expect_code(model, d, "largest prior region past 2^48", CheckPriorBase, 1'b0);
    d = soft_desc(3, 1'b1);
    d.prior_base = 0;
    expect_code(model, d, "prior_base of 0 with the option", 0, 1'b1);

    // the header
    expect_code(model, soft_desc(3, 1'b1), "precision 255", CheckPriorHeader, 1'b1, -1, 1, -1, 255);
    expect_code(model, soft_desc(3, 1'b1), "precision 0", CheckPriorHeader, 1'b1, -1, 1, -1, 0);
    expect_code(model, soft_desc(3, 1'b1), "precision 65535", 0, 1'b1, -1, 1, -1, 65535);
    expect_code(model, soft_desc(3, 1'b1), "precision of the first inactive slot",
                CheckPriorHeader, 1'b1, -1, 1, 2 * 3);
    expect_code(model, soft_desc(3, 1'b1), "precision of the last slot", CheckPriorHeader, 1'b1, -1,
                1, 2 * MaxUsers - 1);
    expect_code(model, soft_desc(3, 1'b1), "first reserved header byte", CheckPriorHeader, 1'b1,
                -1, 1, 2 * MaxUsers);
    expect_code(model, soft_desc(3, 1'b1), "last reserved header byte", CheckPriorHeader, 1'b1, -1,
                1, 127);
    expect_code(model, soft_desc(MaxUsers, 1'b1), "every slot active", 0, 1'b1);
    d = soft_desc(3, 1'b1);
    d.symbols = 0;
    expect_code(model, d, "descriptor error before a bad header", CheckSymbols, 1'b0, -1, 1, 127);
  endtask

  // whole jobs

  // A soft-input job on one channel at every basepoint, at the descriptor's N0. Priors are given per user as
  // a mode: 0 zero, 1 the transmitted bits saturated, 2 random.
  task automatic build_job(input lup_mem_image mem, input lup_job_desc d,
                           input shortint hr[Antennas][MaxUsers],
                           input shortint hi[Antennas][MaxUsers], input int prior_mode[MaxUsers],
                           input int unsigned precision, output int sent[MaxUsers][$]);
    for (int p = 0; p < d.basepoints(); p++)
    for (int c = 0; c < d.columns(); c++)
    for (int b = 0; b < Antennas; b++)
    mem.write_cplx(d.h_addr(p, c) + longint'(4 * b), hr[b][c], hi[b][c]);
    if (d.soft_input()) write_header(mem, d, precision);
    for (int s = 0; s < d.symbols; s++) begin
      for (int k = 0; k < d.nsc; k++) begin
        real xr[MaxUsers], xi[MaxUsers];
        for (int u = 0; u < d.users; u++) begin
          int symbol_bits = int'($urandom % (32'(1) << d.qm[u]));
          nr_point(d.qm[u], symbol_bits, xr[u], xi[u]);
          sent[u].push_back(symbol_bits);
          if (!d.soft_input()) continue;
          for (int q = 0; q < d.qm[u]; q++) begin
            byte prior = 0;
            if (prior_mode[u] == 1) prior = symbol_bits[q] ? -8'sd127 : 8'sd127;
            if (prior_mode[u] == 2) prior = byte'(random_range(-50, 50));
            mem.write8(d.prior_addr(u, s, k, q), 8'(prior));
          end
        end
        // N0 in LSB 2^-30 of full-scale power is the noise power in squared sample LSBs
        for (int b = 0; b < Antennas; b++) begin
          real acc_re = gauss() * $sqrt(real'(d.noise_var) / 2.0);
          real acc_im = gauss() * $sqrt(real'(d.noise_var) / 2.0);
          for (int u = 0; u < d.users; u++) begin
            acc_re += real'(hr[b][u]) * xr[u] - real'(hi[b][u]) * xi[u];
            acc_im += real'(hr[b][u]) * xi[u] + real'(hi[b][u]) * xr[u];
          end
          mem.write_cplx(d.y_addr(s, k) + longint'(4 * b), to_s16(acc_re), to_s16(acc_im));
        end
      end
    end
  endtask

  function automatic lup_job_desc job_of(int users, int stride, bit soft_option,
                                         int unsigned noise_var);
    lup_job_desc d = soft_desc(users, soft_option);
    d.noise_var = noise_var;
    d.stride = stride;
    d.symbols = 2;
    d.nsc = 24;
    d.y_pitch = 24 * VectorBytes + 128;
    return d;
  endfunction

  // Zero priors with r = 1.0 against the plain job: xs is x, so every z is equal, and at the
  // basepoint lanes the per-element SINR is the SINR term up to the rounding of mu, W and T
  // (the LLRs allowed 1 + 1/16 of their size apart).
  task automatic check_zero_priors(input int users, input int stride, input int unsigned noise_var);
    lup_mem_image mem = new();
    lup_job_desc soft_job = job_of(users, stride, 1'b1, noise_var);
    lup_job_desc plain_job = job_of(users, stride, 1'b0, noise_var);
    shortint hr[Antennas][MaxUsers], hi[Antennas][MaxUsers];
    int modes[MaxUsers];
    int sent[MaxUsers][$];
    lup_ref_result soft_result, plain_result;
    int z_differ = 0, llr_apart = 0, compared = 0, worst = 0;
    string label = $sformatf("zero priors, %0d users, stride %0d, N0 %0d", users, stride,
                             noise_var);
    foreach (modes[u]) modes[u] = 0;
    draw_rows(users, hr, hi);
    build_job(mem, soft_job, hr, hi, modes, PrecisionOne, sent);
    soft_result = model.run_job(soft_job, mem);
    plain_result = model.run_job(plain_job, mem);
    for (int u = 0; u < users; u++) begin
      for (int n = 0; n < soft_job.symbols * soft_job.nsc; n++) begin
        int lane = (n % soft_job.nsc) % 16;
        z_differ += int'(soft_result.z_re[u][n] != plain_result.z_re[u][n] ||
                         soft_result.z_im[u][n] != plain_result.z_im[u][n]);
        if (lane % stride != 0) continue;
        for (int q = 0; q < soft_job.qm[u]; q++) begin
          int a = soft_result.llr[u][n*soft_job.qm[u]+q];
          int b = plain_result.llr[u][n*soft_job.qm[u]+q];
          int apart = (a > b) ? a - b : b - a;
          int magnitude = (b < 0) ? -b : b;
          compared++;
          if (apart > worst) worst = apart;
          if (apart > 1 + magnitude / 16) llr_apart++;
        end
      end
    end
    expect_value({label, ": estimates that differ"}, z_differ, 0);
    expect_value({label, ": basepoint LLRs apart"}, llr_apart, 0);
    expect_value({label, ": floors"}, soft_result.floors, plain_result.floors);
    expect_value({label, ": equalizer saturations"}, soft_result.eq_saturations,
                 plain_result.eq_saturations);
    $display("%s: %0d basepoint LLRs, largest difference %0d, saturations %0d / %0d", label,
             compared, worst, soft_result.saturations, plain_result.saturations);
  endtask

  // A user's own priors never enter its LLRs: redrawing them leaves them unchanged.
  task automatic check_extrinsic(input int users, input int stride);
    lup_mem_image mem = new();
    lup_job_desc d = job_of(users, stride, 1'b1, NoiseVarLow);
    shortint hr[Antennas][MaxUsers], hi[Antennas][MaxUsers];
    int modes[MaxUsers];
    int sent[MaxUsers][$];
    lup_ref_result first, second;
    int own = users / 2;
    int changed = 0, others_changed = 0;
    foreach (modes[u]) modes[u] = 2;
    draw_rows(users, hr, hi);
    build_job(mem, d, hr, hi, modes, 640, sent);
    first = model.run_job(d, mem);
    for (int s = 0; s < d.symbols; s++)
    for (int k = 0; k < d.nsc; k++)
    for (int q = 0; q < d.qm[own]; q++)
    mem.write8(d.prior_addr(own, s, k, q), 8'(random_range(-128, 127)));
    second = model.run_job(d, mem);
    for (int u = 0; u < users; u++) begin
      for (int i = 0; i < first.llr[u].size(); i++) begin
        if (u == own) changed += int'(first.llr[u][i] != second.llr[u][i]);
        else others_changed += int'(first.llr[u][i] != second.llr[u][i]);
      end
    end
    expect_value($sformatf("extrinsic, user %0d's LLRs after its own priors changed", own),
                 changed, 0);
    if (users > 1 && others_changed == 0)
      fail("extrinsic: no other user's LLR depends on the changed priors");
    $display("extrinsic: %0d LLRs of other users changed", others_changed);
  endtask

  // Saturated priors of the transmitted bits with a large precision cancel every other user,
  // so the residual is noise alone and every hard decision is right.
  task automatic check_known_symbols(input int users, input int stride);
    lup_mem_image mem = new();
    lup_job_desc d = job_of(users, stride, 1'b1, NoiseVar30dB);
    shortint hr[Antennas][MaxUsers], hi[Antennas][MaxUsers];
    int modes[MaxUsers];
    int sent[MaxUsers][$];
    lup_ref_result res;
    int bit_errors = 0;
    real worst = 0.0;
    foreach (modes[u]) modes[u] = 1;
    draw_rows(users, hr, hi);
    build_job(mem, d, hr, hi, modes, 65535, sent);
    res = model.run_job(d, mem);
    for (int u = 0; u < users; u++) begin
      for (int n = 0; n < d.symbols * d.nsc; n++) begin
        real re, im, distance;
        nr_point(d.qm[u], sent[u][n], re, im);
        distance = $sqrt((res.z_re[u][n] - re) ** 2 + (res.z_im[u][n] - im) ** 2) *
            $sqrt(qam_energy(d.qm[u]));
        if (distance > worst) worst = distance;
        for (int q = 0; q < d.qm[u]; q++) begin
          byte value = res.llr[u][n*d.qm[u]+q];
          if (value == 0 || (value < 0) != (sent[u][n][q] != 0)) bit_errors++;
        end
      end
    end
    expect_value($sformatf("known symbols, %0d users: bit errors", users), bit_errors, 0);
    $display("known symbols, %0d users: largest |z - x| %.3f of the half distance", users, worst);
  endtask

  task automatic run();
    int unsigned unit[MaxUsers], spread[MaxUsers];
    seed_random();
    model = new(1'b0, 1'b1);
    plain_build = new(1'b0);
    foreach (unit[u]) unit[u] = PrecisionOne;
    foreach (spread[u]) spread[u] = (u % 3 == 0) ? 256 : (u % 3 == 1) ? 1024 : 7000;

    check_tables();
    check_soft_map();
    check_element_sinr();
    check_unit_shift();
    check_bpu("r = 1.0", MaxUsers, MaxUsers, unit);
    check_bpu("r = 1.0, three users", 3, 3, unit);
    check_bpu("precisions 1, 4 and 27", MaxUsers, MaxUsers, spread);
    check_bpu("interference columns", MaxUsers - 3, MaxUsers, spread);
    check_floor(0);
    check_floor(256);
    check_cancel();
    check_llr_soft();
    check_descriptors();
    check_zero_priors(MaxUsers, 5, NoiseVar30dB);
    check_zero_priors(MaxUsers, 5, NoiseVarLow);
    check_zero_priors(3, 15, NoiseVarLow);
    check_extrinsic(MaxUsers, 5);
    check_known_symbols(MaxUsers, 5);
    check_known_symbols(4, 15);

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
      int number = (t == 2) ? 4 : t + 1;
      $display("test %0d of an unresolved user held for %0d users", number, test_held[t]);
      if (test_held[t] == 0) fail($sformatf("test %0d of an unresolved user never held", number));
    end
    finish_test(errors);
  endtask

  initial run();

endmodule
