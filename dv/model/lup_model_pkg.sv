package lup_model_pkg;

  import lup_dv_pkg::*;

  localparam int unsigned FftStages = 6;
  localparam int unsigned FftGuardBits = 2;
  localparam int unsigned FftStageWidth = 20;
  localparam int unsigned Twiddles = Antennas / 2;
  localparam int unsigned SeedFirst = 16;
  localparam int unsigned SeedLast = 63;
  localparam int unsigned RecipEntries = 256;
  localparam int unsigned Modulations = 4;
  localparam int unsigned BasepointUnits = 4;
  localparam int unsigned UnitLaneStep = 5;
  localparam int unsigned MaxBitsPerSymbol = 8;
  localparam int unsigned SinrBits = 22;
  localparam longint MuMax = 65535;

  // limits of the tests of an unresolved user: the bias 1 + 2^-4 in LSB 2^-16, and the floors
  // of the plain gain test (LSB 2^-30) and of the soft-input residual test (LSB 2^-24)
  localparam longint BiasLimit = (1 << 16) + (1 << 12);
  localparam longint GainFloor = longint'(1) << 28;
  localparam longint ResidualFloor = longint'(1) << 22;

  // descriptor limits and check codes
  localparam int unsigned JobMaxSymbols = 13;
  localparam int unsigned SubcarrierStep = 12;
  localparam int unsigned JobMaxSubcarriers = 3300;
  localparam int unsigned AddressBits = 48;
  localparam int unsigned RegionAlign = 128;
  localparam int CheckUsers = 'h01;
  localparam int CheckSymbols = 'h02;
  localparam int CheckSubcarriers = 'h03;
  localparam int CheckStride = 'h04;
  localparam int CheckMode = 'h05;
  localparam int CheckBitsPerSymbol = 'h06;
  localparam int CheckHBase = 'h07;
  localparam int CheckYBase = 'h08;
  localparam int CheckYPitch = 'h09;
  localparam int CheckLlrBase = 'h0a;
  localparam int CheckLlrOverlap = 'h0b;
  localparam int CheckReserved = 'h0c;
  localparam int CheckSetStarts = 'h0d;
  localparam int CheckPriorBase = 'h0e;
  localparam int CheckPriorHeader = 'h0f;

  // soft input
  localparam int unsigned SoftTableEntries = 129;
  localparam int unsigned PrecisionOne = 256;
  localparam int unsigned TermMax22 = (1 << 22) - 1;
  localparam int unsigned NoiseMax = (1 << 24) - 1;

  // number format operators

  function automatic longint rs(longint x, int k);
    if (k > 0) return (x + (longint'(1) <<< (k - 1))) >>> k;
    return x <<< (-k);
  endfunction

  function automatic int msb(longint x);
    int position = 0;
    for (int i = 0; i < 63; i++) if (x[i]) position = i;
    return position;
  endfunction

  function automatic longint abs1(longint x);
    return (x >= 0) ? x : -x - 1;
  endfunction

  function automatic longint abs_value(longint x);
    return (x >= 0) ? x : -x;
  endfunction

  function automatic longint max_value(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  function automatic int bitrev6(int k);
    int result = 0;
    for (int i = 0; i < 6; i++) if (k[i]) result |= 1 << (5 - i);
    return result;
  endfunction

  // round(v) = floor(v + 0.5)
  function automatic longint round_real(real v);
    return longint'($floor(v + 0.5));
  endfunction

  // variable-point operand: 12-bit mantissas with one shared exponent, at most 7, or 8 for
  // the 20-bit sums of the bias engine's gain
  function automatic void to_vp(input longint re, input longint im, output longint mant_re,
                                output longint mant_im, output int exponent,
                                input int top_exponent = 7);
    exponent = 0;
    while (exponent < top_exponent &&
           ((re >>> exponent) < -2048 || (re >>> exponent) > 2047 ||
            (im >>> exponent) < -2048 || (im >>> exponent) > 2047))
    exponent++;
    mant_re = re >>> exponent;
    mant_im = im >>> exponent;
  endfunction

  // full variable-point complex product on the fixed-point grid of the two operands
  function automatic void vp_mul(input longint a_re, input longint a_im, input longint b_re,
                                 input longint b_im, output longint p_re, output longint p_im);
    longint ma_re, ma_im, mb_re, mb_im;
    int ea, eb;
    to_vp(a_re, a_im, ma_re, ma_im, ea);
    to_vp(b_re, b_im, mb_re, mb_im, eb);
    p_re = (ma_re * mb_re - ma_im * mb_im) <<< (ea + eb);
    p_im = (ma_re * mb_im + ma_im * mb_re) <<< (ea + eb);
  endfunction

  // full product of vp(W) and vpg(g), whose exponent reaches 8
  function automatic void vp_gain_mul(input longint w_re, input longint w_im, input longint g_re,
                                      input longint g_im, output longint p_re,
                                      output longint p_im);
    longint mw_re, mw_im, mg_re, mg_im;
    int ew, eg;
    to_vp(w_re, w_im, mw_re, mw_im, ew);
    to_vp(g_re, g_im, mg_re, mg_im, eg, 8);
    p_re = (mw_re * mg_re - mw_im * mg_im) <<< (ew + eg);
    p_im = (mw_re * mg_im + mw_im * mg_re) <<< (ew + eg);
  endfunction

  // sat_s without an event
  function automatic longint clamp_s(longint x, int n);
    longint upper = (longint'(1) <<< (n - 1)) - 1;
    longint lower = -(longint'(1) <<< (n - 1));
    return (x > upper) ? upper : (x < lower) ? lower : x;
  endfunction

  // real part only, as in the bias engine
  function automatic longint vp_mul_re(longint a_re, longint a_im, longint b_re, longint b_im);
    longint ma_re, ma_im, mb_re, mb_im;
    int ea, eb;
    to_vp(a_re, a_im, ma_re, ma_im, ea);
    to_vp(b_re, b_im, mb_re, mb_im, eb);
    return (ma_re * mb_re - ma_im * mb_im) <<< (ea + eb);
  endfunction

  // results of one job
  class lup_ref_result;
    byte llr[MaxUsers][$];
    longint unsigned saturations;
    longint unsigned floors;
    longint unsigned gated;
    real z_re[MaxUsers][$];
    real z_im[MaxUsers][$];
    longint unsigned matrices;

    // saturations split by the unit that reports them
    longint unsigned fft_saturations;
    longint unsigned bpu_saturations;
    longint unsigned eq_saturations;
    longint unsigned llr_saturations;

    function new();
      saturations = 0;
      floors = 0;
      gated = 0;
      fft_saturations = 0;
      bpu_saturations = 0;
      eq_saturations = 0;
      llr_saturations = 0;
      matrices = 0;
    endfunction
  endclass

  class lup_ref_model;

    bit fr1;

    // tables built from their formulas
    longint tw_re[Twiddles];
    longint tw_im[Twiddles];
    longint seed[SeedLast+1];
    longint recip_table[RecipEntries];
    longint c_q[Modulations];
    longint k_q[Modulations];
    longint n_q[Modulations];
    longint v_q[Modulations];
    longint tanh_table[SoftTableEntries];
    longint sech_table[SoftTableEntries];

    // BUILD.SOFT of the build: without it bit 0 of the options is reserved
    bit soft_build;

    // soft-input state of the last bpu_soft() call, for the self-checks
    longint last_loading[MaxUsers];
    longint last_floor_add[MaxUsers];
    longint last_lambda[MaxUsers];
    int last_unit_shift[MaxUsers];
    longint last_unit_re[MaxUsers][MaxUsers];   // [j][i]: entry i of unit column j
    longint last_unit_im[MaxUsers][MaxUsers];
    int last_matrix_sat;
    int last_bias_sat;

    // Cholesky state of the last bpu() call, for the self-checks
    longint last_r[MaxUsers];
    longint last_pivot[MaxUsers];

    // bias engine state of the last call: the bias before its clamp (LSB 2^-16), the gain x
    // (LSB 2^-12) of each user's row on the other columns, the residual d of a soft-input job,
    // and the users found unresolved
    longint last_mu_raw[MaxUsers];
    longint last_gain_re[MaxUsers];
    longint last_gain_im[MaxUsers];
    longint last_residual_re[MaxUsers];
    longint last_residual_im[MaxUsers];
    bit last_unresolved[MaxUsers];

    protected int events;
    protected bit counting;

    function new(bit fr1_build, bit soft_option = 1'b0);
      int c2[Modulations] = '{2, 10, 42, 170};
      fr1 = fr1_build;
      soft_build = soft_option;
      for (int k = 0; k < Twiddles; k++) begin
        real angle = 2.0 * 3.14159265358979323846 * real'(k) / real'(Antennas);
        tw_re[k] = round_real(16384.0 * $cos(angle));
        tw_im[k] = round_real(-16384.0 * $sin(angle));
      end
      foreach (seed[i]) seed[i] = 0;
      for (int i = SeedFirst; i <= SeedLast; i++)
        seed[i] = round_real(65536.0 / $sqrt((real'(i) + 0.5) / 16.0));
      // round(2^24 / (i + 256.5)) in integers, exact because the divisor is odd
      for (int i = 0; i < RecipEntries; i++) begin
        longint divisor = longint'(2 * i + 513);
        recip_table[i] = ((longint'(1) << 26) + divisor) / (2 * divisor);
      end
      for (int m = 0; m < Modulations; m++) begin
        c_q[m] = round_real(4096.0 * $sqrt(real'(c2[m])));
        k_q[m] = round_real(16384.0 * 4.0 / real'(c2[m]));
        n_q[m] = round_real(real'(longint'(1) << (16 + m)) / $sqrt(real'(c2[m])));
        v_q[m] = round_real(real'(longint'(1) << (16 + 2 * m)) / real'(c2[m]));
      end
      for (int i = 0; i < SoftTableEntries; i++) begin
        real cosine = $cosh(real'(i) / 8.0);
        tanh_table[i] = round_real(4096.0 * $tanh(real'(i) / 8.0));
        sech_table[i] = round_real(4096.0 / (cosine * cosine));
      end
      events   = 0;
      counting = 1'b1;
    endfunction

    // saturation with event counting

    protected function longint sat_s(longint x, int n);
      longint upper = (longint'(1) <<< (n - 1)) - 1;
      longint lower = -(longint'(1) <<< (n - 1));
      if (x > upper) begin
        if (counting) events++;
        return upper;
      end
      if (x < lower) begin
        if (counting) events++;
        return lower;
      end
      return x;
    endfunction

    protected function longint sat_u(longint x, int n);
      longint upper = (longint'(1) <<< n) - 1;
      if (x > upper) begin
        if (counting) events++;
        return upper;
      end
      if (x < 0) begin
        if (counting) events++;
        return 0;
      end
      return x;
    endfunction

    // interpolation weight round(1024 n / S), exact because S is odd
    function int interp_weight(int n, int stride);
      return (2048 * n + stride) / (2 * stride);
    endfunction

    // beamspace FFT of one lane; yr[k], yi[k] is output cycle k, beam bitrev6(k)
    function void fft64(input bit beamspace, input shortint xr[Antennas],
                        input shortint xi[Antennas], output shortint yr[Antennas],
                        output shortint yi[Antennas], output int sat);
      longint ar[Antennas];
      longint ai[Antennas];
      events   = 0;
      counting = 1'b1;
      if (!beamspace || fr1) begin
        yr  = xr;
        yi  = xi;
        sat = 0;
        return;
      end
      foreach (ar[n]) begin
        ar[n] = longint'(xr[n]) <<< FftGuardBits;
        ai[n] = longint'(xi[n]) <<< FftGuardBits;
      end

      for (int s = 1; s <= FftStages; s++) begin
        int half = 1 << (FftStages - s);
        int sigma = s % 2;
        for (int n0 = 0; n0 < Antennas; n0 += 2 * half) begin
          for (int n = 0; n < half; n++) begin
            int k = n << (s - 1);
            longint a_re = ar[n0+n];
            longint a_im = ai[n0+n];
            longint b_re = ar[n0+n+half];
            longint b_im = ai[n0+n+half];
            longint d_re = a_re - b_re;
            longint d_im = a_im - b_im;
            ar[n0+n] = sat_s(rs(a_re + b_re, sigma), FftStageWidth);
            ai[n0+n] = sat_s(rs(a_im + b_im, sigma), FftStageWidth);
            ar[n0+n+half] = sat_s(rs(d_re * tw_re[k] - d_im * tw_im[k], 14 + sigma), FftStageWidth);
            ai[n0+n+half] = sat_s(rs(d_re * tw_im[k] + d_im * tw_re[k], 14 + sigma), FftStageWidth);
          end
        end
      end

      foreach (ar[k]) begin
        yr[k] = shortint'(sat_s(rs(ar[k], FftGuardBits), 16));
        yi[k] = shortint'(sat_s(rs(ai[k], FftGuardBits), 16));
      end
      sat = events;
    endfunction

    // reciprocal square root of a pivot, u25 with LSB 2^-17
    function longint rsqrt(longint d);
      int p = msb(d);
      int s = (p - 20) >>> 1;
      longint m = d <<< (2 - 2 * s);
      longint y = seed[int'(m>>18)];
      for (int step = 0; step < 2; step++) begin
        longint a = rs(y * y, 16);
        longint b = rs(m * a, 22);
        longint c = 3 * 65536 - b;
        y = rs(y * c, 17);
      end
      return y <<< (1 - s);
    endfunction

    // reciprocal of a value x >= 1: 1 / x ~ refined * 2^-(shift + 7) for x with LSB 2^-16,
    // refined u24 LSB 2^-22
    function void recip(input longint x, output longint refined, output int shift);
      longint normalized;
      longint seed_value;
      longint residual;
      shift = msb(x);
      // a value above 16 bits is truncated to its top 16
      normalized = (shift <= 15) ? x <<< (15 - shift) : x >>> (shift - 15);
      seed_value = recip_table[int'((normalized>>7)&255)];
      residual = (longint'(1) <<< 32) - normalized * seed_value;
      refined = rs(seed_value * residual, 24);
    endfunction

    // Bias engine of one basepoint: inverse bias (LSB 2^-12) and SINR term (LSB 2^-6), or mu
    // with soft input. The gain x of a user's row is taken on the other columns below
    // `columns`, or below `users` when that is larger. Users found unresolved are marked in
    // last_unresolved, and the soft-input test, which needs the noise term, is left to
    // bpu_soft().
    function void bias_engine(
        input int users, input shortint wr[Antennas][MaxUsers],
        input shortint wi[Antennas][MaxUsers], input shortint hr[Antennas][MaxUsers],
        input shortint hi[Antennas][MaxUsers], output int unsigned inv_bias[MaxUsers],
        output int unsigned sinr[MaxUsers], output int sat, input bit soft_input = 1'b0,
        input int columns = 0, input bit [MaxUsers-1:0] floored = '0);
      int active = (columns > users) ? columns : users;
      events = 0;
      for (int u = 0; u < MaxUsers; u++) begin
        longint mu_acc = 0;
        longint gain_re = 0;
        longint gain_im = 0;
        longint mu_raw;
        longint mu;
        longint recip_mu;
        longint recip_rest;
        longint sinr_value;
        longint gain_power;
        int shift;
        int shift_q;
        counting = (u < users);
        inv_bias[u] = 0;
        sinr[u] = 0;
        last_mu_raw[u] = 0;
        last_gain_re[u] = 0;
        last_gain_im[u] = 0;
        last_unresolved[u] = 1'b0;
        if (u >= users) continue;
        for (int b = 0; b < Antennas; b++) begin
          longint sum_re = 0;
          longint sum_im = 0;
          longint p_re, p_im;
          mu_acc += vp_mul_re(longint'(wr[b][u]), longint'(wi[b][u]), longint'(hr[b][u]),
                              longint'(hi[b][u]));
          for (int j = 0; j < active; j++) begin
            if (j == u) continue;
            sum_re += longint'(hr[b][j]);
            sum_im += longint'(hi[b][j]);
          end
          vp_gain_mul(longint'(wr[b][u]), longint'(wi[b][u]), sum_re, sum_im, p_re, p_im);
          gain_re += p_re;
          gain_im += p_im;
        end
        last_gain_re[u] = clamp_s(rs(gain_re, 11), 16);
        last_gain_im[u] = clamp_s(rs(gain_im, 11), 16);

        // the clamp removes rounding error only and is not a saturation event
        mu_raw = rs(mu_acc, 7);
        last_mu_raw[u] = mu_raw;
        mu = mu_raw;
        if (mu < 1) mu = 1;
        if (mu > MuMax) mu = MuMax;
        recip(mu, recip_mu, shift);
        inv_bias[u] = 32'(sat_u(rs(recip_mu, shift - 5), 16));
        last_unresolved[u] = floored[u] || mu_raw > BiasLimit;
        if (soft_input) begin
          sinr[u] = 32'(mu);
          continue;
        end
        recip(65536 - mu, recip_rest, shift_q);
        sinr_value = rs(mu * recip_rest, 17 + shift_q);
        if (sinr_value >= (longint'(1) <<< SinrBits))
          $error("sinr term %0d of mu %0d exceeds %0d bits", sinr_value, mu, SinrBits);
        gain_power = last_gain_re[u] * last_gain_re[u] + last_gain_im[u] * last_gain_im[u];
        if ((gain_power <<< 6) > max_value(mu * (65536 - mu), GainFloor))
          last_unresolved[u] = 1'b1;
        sinr[u] = last_unresolved[u] ? 0 : 32'(sinr_value);
      end
      counting = 1'b1;
      sat = events;
    endfunction

    // Basepoint unit: h rows as they leave the FFT, W rows in the same order (LSB 2^-8). The
    // matrix has `columns` active columns, the users followed by the interference vectors, and
    // the bias engine serves the users only.
    function void bpu(input int users, input int columns, input int unsigned noise_var,
                      input shortint hr[Antennas][MaxUsers], input shortint hi[Antennas][MaxUsers],
                      output shortint wr[Antennas][MaxUsers],
                      output shortint wi[Antennas][MaxUsers],
                      output int unsigned inv_bias[MaxUsers], output int unsigned sinr[MaxUsers],
                      output int sat, output int floors);
      longint loading[MaxUsers];
      shortint t_re[MaxUsers][MaxUsers];
      shortint t_im[MaxUsers][MaxUsers];
      int unsigned n[MaxUsers];
      foreach (loading[c]) loading[c] = longint'(noise_var);
      bpu_soft(users, columns, noise_var, loading, 1'b0, hr, hi, wr, wi, inv_bias, sinr, t_re,
               t_im, n, sat, floors);
    endfunction

    // loading l[c] of a column of precision r (LSB 2^-8), LSB 2^-30
    function longint loading(int unsigned noise_var, int unsigned precision);
      return rs(longint'(noise_var) * longint'(precision), 8);
    endfunction

    // loadings of a job's columns; interference columns and a job without soft input take 1.0
    function void job_loadings(input int users, input int columns, input int unsigned noise_var,
                               input bit soft_input, input int unsigned precision[MaxUsers],
                               output longint loadings[MaxUsers]);
      foreach (loadings[c]) begin
        int unsigned r = (soft_input && c < users) ? precision[c] : PrecisionOne;
        loadings[c] = (c < columns) ? loading(noise_var, r) : 0;
      end
    endfunction

    // rs(N0 * S + 2^6 * P, 24), whose sum needs 70 bits
    function longint noise_term(int unsigned noise_var, longint w_sum, longint p_sum);
      bit [127:0] total = 128'(noise_var) * 128'(w_sum) + (128'(p_sum) << 6);
      total = (total + (128'(1) << 23)) >> 24;
      if (total > 128'(64'h7fff_ffff_ffff_ffff)) return 64'h7fff_ffff_ffff_ffff;
      return longint'(total);
    endfunction

    // unit column shift k_j = floor((18 - msb(lambda)) / 2), 0 for a zero loading
    function int unit_shift(longint lambda);
      if (lambda == 0) return 0;
      return (18 - msb(lambda)) >>> 1;
    endfunction

    // Forward and back substitution of one row through the factor. The forward initial values
    // are given; the back substitution starts from rs(z, shift - 4), which is z * 2^4 for an
    // antenna row. Results w with LSB 2^-20.
    protected function void substitute(input int columns, input longint lr[MaxUsers][MaxUsers],
                                       input longint li[MaxUsers][MaxUsers],
                                       input longint r[MaxUsers], input longint init_re[MaxUsers],
                                       input longint init_im[MaxUsers], input int shift,
                                       output longint w_re[MaxUsers],
                                       output longint w_im[MaxUsers]);
      longint zr[MaxUsers];
      longint zi[MaxUsers];
      for (int i = 0; i < MaxUsers; i++) begin
        longint acc_re = init_re[i];
        longint acc_im = init_im[i];
        counting = (i < columns);
        for (int k = 0; k < i; k++) begin
          longint p_re = lr[i][k] * zr[k] - li[i][k] * zi[k];
          longint p_im = lr[i][k] * zi[k] + li[i][k] * zr[k];
          acc_re = sat_s(acc_re - rs(p_re, 13), 24);
          acc_im = sat_s(acc_im - rs(p_im, 13), 24);
        end
        zr[i] = sat_s(rs(acc_re * r[i], 24), 16);
        zi[i] = sat_s(rs(acc_im * r[i], 24), 16);
      end
      for (int i = MaxUsers - 1; i >= 0; i--) begin
        longint acc_re, acc_im;
        counting = (i < columns);
        acc_re = sat_s(rs(zr[i], shift - 4), 24);
        acc_im = sat_s(rs(zi[i], shift - 4), 24);
        for (int k = MaxUsers - 1; k > i; k--) begin
          longint p_re = lr[k][i] * w_re[k] + li[k][i] * w_im[k];
          longint p_im = lr[k][i] * w_im[k] - li[k][i] * w_re[k];
          acc_re = sat_s(acc_re - rs(p_re, 20), 24);
          acc_im = sat_s(acc_im - rs(p_im, 20), 24);
        end
        w_re[i] = sat_s(rs(acc_re * r[i], 17), 24);
        w_im[i] = sat_s(rs(acc_im * r[i], 17), 24);
      end
    endfunction

    // Basepoint unit with a loading per column. Without soft input the loadings are N0 and
    // the results are those of bpu(). With soft input the unit columns follow the antenna
    // rows, `sinr` carries mu, and the T block (LSB 2^-12, t[u][j] for users u != j) and the
    // noise term n (LSB 2^-22) are formed; otherwise both are zero.
    function void bpu_soft(input int users, input int columns, input int unsigned noise_var,
                           input longint loading[MaxUsers], input bit soft_input,
                           input shortint hr[Antennas][MaxUsers],
                           input shortint hi[Antennas][MaxUsers],
                           output shortint wr[Antennas][MaxUsers],
                           output shortint wi[Antennas][MaxUsers],
                           output int unsigned inv_bias[MaxUsers],
                           output int unsigned sinr[MaxUsers],
                           output shortint t_re[MaxUsers][MaxUsers],
                           output shortint t_im[MaxUsers][MaxUsers],
                           output int unsigned n[MaxUsers], output int sat, output int floors);
      longint ar[MaxUsers][MaxUsers];
      longint ai[MaxUsers][MaxUsers];
      longint lr[MaxUsers][MaxUsers];
      longint li[MaxUsers][MaxUsers];
      longint r[MaxUsers];
      int bias_sat;

      events = 0;
      floors = 0;
      foreach (lr[i, j]) begin
        lr[i][j] = 0;
        li[i][j] = 0;
      end
      foreach (t_re[u, j]) begin
        t_re[u][j] = 0;
        t_im[u][j] = 0;
      end
      foreach (n[u]) n[u] = 0;
      foreach (last_unit_re[j, i]) begin
        last_unit_re[j][i] = 0;
        last_unit_im[j][i] = 0;
      end
      last_loading = loading;

      // gram and loading
      for (int i = 0; i < MaxUsers; i++) begin
        counting = (i < columns);
        for (int j = 0; j <= i; j++) begin
          if (i < columns) begin
            longint g_re = 0;
            longint g_im = 0;
            for (int b = 0; b < Antennas; b++) begin
              g_re += longint'(hr[b][i]) * hr[b][j] + longint'(hi[b][i]) * hi[b][j];
              g_im += longint'(hr[b][i]) * hi[b][j] - longint'(hi[b][i]) * hr[b][j];
            end
            if (i == j) begin
              g_re += loading[i];
              g_im = 0;
            end
            ar[i][j] = sat_s(rs(g_re, 4), 24);
            ai[i][j] = (i == j) ? 0 : sat_s(rs(g_im, 4), 24);
          end else begin
            ar[i][j] = (i == j) ? (longint'(1) << 20) : 0;
            ai[i][j] = 0;
          end
        end
      end

      // cholesky, with the floor's addition kept per column
      for (int j = 0; j < MaxUsers; j++) begin
        longint d = ar[j][j];
        last_floor_add[j] = 0;
        if (d < 64) begin
          last_floor_add[j] = 64 - d;
          d = 64;
          if (j < columns) floors++;
        end
        last_pivot[j] = d;
        last_lambda[j] = (j < columns) ? loading[j] + 16 * last_floor_add[j] : 0;
        r[j] = rsqrt(d);
        for (int i = j + 1; i < MaxUsers; i++) begin
          counting = (i < columns);
          lr[i][j] = sat_s(rs(ar[i][j] * r[j], 17), 24);
          li[i][j] = sat_s(rs(ai[i][j] * r[j], 17), 24);
        end
        for (int i = j + 1; i < MaxUsers; i++) begin
          counting = (i < columns);
          for (int k = j + 1; k <= i; k++) begin
            if (k == i) begin
              ar[i][i] = sat_s(ar[i][i] - rs(lr[i][j] * lr[i][j] + li[i][j] * li[i][j], 20), 24);
            end else begin
              longint p_re = lr[i][j] * lr[k][j] + li[i][j] * li[k][j];
              longint p_im = li[i][j] * lr[k][j] - lr[i][j] * li[k][j];
              ar[i][k] = sat_s(ar[i][k] - rs(p_re, 20), 24);
              ai[i][k] = sat_s(ai[i][k] - rs(p_im, 20), 24);
            end
          end
        end
      end
      last_r = r;

      // antenna rows
      for (int b = 0; b < Antennas; b++) begin
        longint init_re[MaxUsers];
        longint init_im[MaxUsers];
        longint w_re[MaxUsers];
        longint w_im[MaxUsers];
        for (int i = 0; i < MaxUsers; i++) begin
          counting = (i < columns);
          init_re[i] = sat_s(longint'(hr[b][i]) <<< 8, 24);
          init_im[i] = sat_s((-longint'(hi[b][i])) <<< 8, 24);
        end
        substitute(columns, lr, li, r, init_re, init_im, 0, w_re, w_im);
        for (int i = 0; i < MaxUsers; i++) begin
          counting = (i < columns);
          wr[b][i] = shortint'(sat_s(rs(w_re[i], 6), 16));
          wi[b][i] = shortint'(sat_s(rs(w_im[i], 6), 16));
        end
      end

      // unit columns, one per active column in increasing order
      foreach (last_unit_shift[j]) last_unit_shift[j] = 0;
      if (soft_input) begin
        for (int j = 0; j < columns; j++) begin
          longint init_re[MaxUsers];
          longint init_im[MaxUsers];
          longint w_re[MaxUsers];
          longint w_im[MaxUsers];
          int shift = unit_shift(last_lambda[j]);
          last_unit_shift[j] = shift;
          foreach (init_re[i]) begin
            init_re[i] = 0;
            init_im[i] = 0;
          end
          counting = 1'b1;
          init_re[j] = sat_s(rs(last_lambda[j], 1 - shift), 24);
          substitute(columns, lr, li, r, init_re, init_im, shift, w_re, w_im);
          foreach (w_re[i]) begin
            last_unit_re[j][i] = w_re[i];
            last_unit_im[j][i] = w_im[i];
          end
        end
      end
      counting = 1'b1;
      last_matrix_sat = events;

      begin
        bit [MaxUsers-1:0] floored;
        foreach (last_floor_add[j]) floored[j] = last_floor_add[j] != 0;
        bias_engine(users, wr, wi, hr, hi, inv_bias, sinr, bias_sat, soft_input, columns, floored);
      end

      // T block and noise term, counted for the users
      foreach (last_residual_re[u]) begin
        last_residual_re[u] = 0;
        last_residual_im[u] = 0;
      end
      if (soft_input) begin
        events = 0;
        for (int u = 0; u < users; u++) begin
          longint w_sum = 0;
          longint p_sum = 0;
          longint residual_re = last_gain_re[u];
          longint residual_im = last_gain_im[u];
          counting = 1'b1;
          for (int j = 0; j < users; j++) begin
            if (j == u) continue;
            t_re[u][j] = shortint'(sat_s(rs(-last_unit_re[j][u], 8), 16));
            t_im[u][j] = shortint'(sat_s(rs(-last_unit_im[j][u], 8), 16));
          end
          for (int b = 0; b < Antennas; b++)
          w_sum += longint'(wr[b][u]) * wr[b][u] + longint'(wi[b][u]) * wi[b][u];
          for (int c = users; c < columns; c++)
          p_sum += last_unit_re[c][u] * last_unit_re[c][u] +
              last_unit_im[c][u] * last_unit_im[c][u];
          n[u] = 32'(sat_u(noise_term(noise_var, w_sum, p_sum), 24));

          // the gain that the cancellation does not know of, with the interference columns'
          // terms formed like T and never counted
          for (int j = 0; j < columns; j++) begin
            if (j == u) continue;
            if (j < users) begin
              residual_re -= longint'(t_re[u][j]);
              residual_im -= longint'(t_im[u][j]);
            end else begin
              residual_re -= clamp_s(rs(-last_unit_re[j][u], 8), 16);
              residual_im -= clamp_s(rs(-last_unit_im[j][u], 8), 16);
            end
          end
          last_residual_re[u] = residual_re;
          last_residual_im[u] = residual_im;
          if (residual_re * residual_re + residual_im * residual_im >
              max_value(longint'(n[u]) <<< 4, ResidualFloor))
            last_unresolved[u] = 1'b1;

          // The terms of an unresolved user say nothing of the element, so the largest noise
          // term replaces the formula after the formula's saturation is counted.
          if (last_unresolved[u]) n[u] = NoiseMax;
        end
        counting = 1'b1;
        bias_sat += events;
      end
      last_bias_sat = bias_sat;
      sat = last_matrix_sat + bias_sat;
    endfunction

    // unit of a basepoint lane; at stride 15 pair 0 is units {0, 3} and pair 1 units {1, 2}
    function int basepoint_unit(int stride, int pair, int basepoint_lane);
      if (stride == 15 && pair != 0) return (basepoint_lane == 0) ? 1 : 2;
      return basepoint_lane / UnitLaneStep;
    endfunction

    // Interpolated W rows and terms of one lane of a group. The basepoint inputs are indexed by
    // basepoint unit, unit k serving lane 5k (units 0 to 3 at stride 5, units 0 and 3 at
    // stride 15). At stride 15 pair 1 reads units 1 and 2 in place of units 0 and 3. Units
    // without a basepoint in the group's valid lanes are not read.
    function void interp(
        input int stride, input int valid_lanes, input int lane,
        input shortint bwr[BasepointUnits][Antennas][MaxUsers],
        input shortint bwi[BasepointUnits][Antennas][MaxUsers],
        input int unsigned binv[BasepointUnits][MaxUsers],
        input int unsigned bsinr[BasepointUnits][MaxUsers], output shortint wr[Antennas][MaxUsers],
        output shortint wi[Antennas][MaxUsers], output int unsigned inv_bias[MaxUsers],
        output int unsigned sinr[MaxUsers], input int pair = 0);
      int lane_a = 0;
      int lane_b = -1;
      int unit_a, unit_b;
      longint c;
      for (int bl = 0; bl < int'(Lanes); bl += stride) begin
        if (bl >= valid_lanes) break;
        if (bl <= lane) lane_a = bl;
        else if (lane_b < 0) lane_b = bl;
      end
      unit_a = basepoint_unit(stride, pair, lane_a);
      if (lane == lane_a || lane_b < 0) begin
        wr = bwr[unit_a];
        wi = bwi[unit_a];
        inv_bias = binv[unit_a];
        sinr = bsinr[unit_a];
        return;
      end
      unit_b = basepoint_unit(stride, pair, lane_b);
      c = longint'(interp_weight(lane - lane_a, lane_b - lane_a));
      for (int b = 0; b < Antennas; b++) begin
        for (int u = 0; u < MaxUsers; u++) begin
          wr[b][u] = shortint'(rs((1024 - c) * bwr[unit_a][b][u] + c * bwr[unit_b][b][u], 10));
          wi[b][u] = shortint'(rs((1024 - c) * bwi[unit_a][b][u] + c * bwi[unit_b][b][u], 10));
        end
      end
      for (int u = 0; u < MaxUsers; u++) begin
        inv_bias[u] = 32'(rs((1024 - c) * binv[unit_a][u] + c * binv[unit_b][u], 10));
        sinr[u] = 32'(rs((1024 - c) * bsinr[unit_a][u] + c * bsinr[unit_b][u], 10));
      end
    endfunction

    // one interpolated value, V_l = rs((1024 - c) V_a + c V_b, 10)
    function longint interp_value(longint left, longint right, int weight);
      return rs((1024 - longint'(weight)) * left + longint'(weight) * right, 10);
    endfunction

    // Interpolation weight and basepoint units of one lane, as interp() takes them; `weight` is
    // 0 when the lane uses the left unit's values alone.
    function void lane_weight(input int stride, input int valid_lanes, input int lane,
                              output int unit_a, output int unit_b, output int weight,
                              input int pair = 0);
      int lane_a = 0;
      int lane_b = -1;
      for (int bl = 0; bl < int'(Lanes); bl += stride) begin
        if (bl >= valid_lanes) break;
        if (bl <= lane) lane_a = bl;
        else if (lane_b < 0) lane_b = bl;
      end
      unit_a = basepoint_unit(stride, pair, lane_a);
      unit_b = unit_a;
      weight = 0;
      if (lane == lane_a || lane_b < 0) return;
      unit_b = basepoint_unit(stride, pair, lane_b);
      weight = interp_weight(lane - lane_a, lane_b - lane_a);
    endfunction

    // T row and noise term of user u at weight c between two basepoints
    function void interp_soft_user(input int weight, input shortint ta_re[MaxUsers],
                                   input shortint ta_im[MaxUsers], input int unsigned na,
                                   input shortint tb_re[MaxUsers], input shortint tb_im[MaxUsers],
                                   input int unsigned nb, output shortint t_re[MaxUsers],
                                   output shortint t_im[MaxUsers], output int unsigned n);
      for (int j = 0; j < MaxUsers; j++) begin
        t_re[j] = shortint'(interp_value(longint'(ta_re[j]), longint'(tb_re[j]), weight));
        t_im[j] = shortint'(interp_value(longint'(ta_im[j]), longint'(tb_im[j]), weight));
      end
      n = 32'(interp_value(longint'(na), longint'(nb), weight));
    endfunction

    // sign mean t (LSB 2^-12) and variance s (LSB 2^-12) of one prior byte
    function void prior_sign(input byte prior, output longint t, output longint s);
      int magnitude = (prior < 0) ? -int'(prior) : int'(prior);
      t = (prior < 0) ? -tanh_table[magnitude] : tanh_table[magnitude];
      s = sech_table[magnitude];
    endfunction

    // Soft mapper of one lane and user: the Q prior bytes in LLR bit order give the mean xh
    // (s16 per part, LSB 2^-14) and the variance e (u16, LSB 2^-14). A Q other than 2, 4, 6
    // or 8 gives zeros.
    function void soft_map(input int qm, input byte prior[MaxBitsPerSymbol],
                           output shortint xh_re, output shortint xh_im, output int unsigned e);
      int per_axis = qm / 2;
      int modulation = per_axis - 1;
      longint mean[2];
      longint variance = 0;
      xh_re = 0;
      xh_im = 0;
      e = 0;
      if (qm != 2 && qm != 4 && qm != 6 && qm != 8) return;
      for (int axis = 0; axis < 2; axis++) begin
        longint t[MaxBitsPerSymbol/2];
        longint s[MaxBitsPerSymbol/2];
        longint level[MaxBitsPerSymbol/2];
        for (int k = 0; k < per_axis; k++) prior_sign(prior[2*k+axis], t[k], s[k]);
        level[per_axis-1] = 4096;
        for (int k = per_axis - 2; k >= 0; k--)
        level[k] = (longint'(1) <<< (per_axis - 1 - k + 12)) - rs(t[k+1] * level[k+1], 12);
        mean[axis] = t[0] * level[0];
        for (int k = 0; k < per_axis; k++) variance += s[k] * rs(level[k] * level[k], 12);
      end
      xh_re = shortint'(rs(mean[0] * n_q[modulation], 25 + per_axis));
      xh_im = shortint'(rs(mean[1] * n_q[modulation], 25 + per_axis));
      e = 32'(rs(variance * v_q[modulation], 24 + 2 * per_axis));
    endfunction

    // Cancellation term (LSB 2^-13 per part) and NPI (LSB 2^-38) of user u from the lane's
    // interpolated T row and noise term and the other users' soft symbols. Neither saturates,
    // so `sat` is always 0.
    function void cancel_npi(input int users, input int u, input shortint t_re[MaxUsers],
                             input shortint t_im[MaxUsers], input int unsigned n,
                             input shortint xh_re[MaxUsers], input shortint xh_im[MaxUsers],
                             input int unsigned e[MaxUsers], output longint cancel_re,
                             output longint cancel_im, output longint npi, output int sat);
      longint acc_re = 0;
      longint acc_im = 0;
      npi = longint'(n) <<< 16;
      for (int j = 0; j < users; j++) begin
        if (j == u) continue;
        acc_re += longint'(t_re[j]) * xh_re[j] - longint'(t_im[j]) * xh_im[j];
        acc_im += longint'(t_re[j]) * xh_im[j] + longint'(t_im[j]) * xh_re[j];
        npi += (longint'(t_re[j]) * t_re[j] + longint'(t_im[j]) * t_im[j]) * longint'(e[j]);
      end
      cancel_re = rs(acc_re, 13);
      cancel_im = rs(acc_im, 13);
      sat = 0;
    endfunction

    // the same from the T rows and noise terms of the lane's two basepoints and its weight
    function void cancel_user(input int users, input int u, input int weight,
                              input shortint ta_re[MaxUsers], input shortint ta_im[MaxUsers],
                              input int unsigned na, input shortint tb_re[MaxUsers],
                              input shortint tb_im[MaxUsers], input int unsigned nb,
                              input shortint xh_re[MaxUsers], input shortint xh_im[MaxUsers],
                              input int unsigned e[MaxUsers], output longint cancel_re,
                              output longint cancel_im, output longint npi, output int sat);
      shortint t_re[MaxUsers];
      shortint t_im[MaxUsers];
      int unsigned n;
      interp_soft_user(weight, ta_re, ta_im, na, tb_re, tb_im, nb, t_re, t_im, n);
      cancel_npi(users, u, t_re, t_im, n, xh_re, xh_im, e, cancel_re, cancel_im, npi, sat);
    endfunction

    // SINR of one element, mu^2 / npi (LSB 2^-6), clamped to 22 bits and never counted
    function int unsigned element_sinr(longint mu, longint npi);
      longint refined;
      longint scaled;
      longint value;
      int shift;
      if (npi == 0) return TermMax22;
      recip(npi, refined, shift);
      scaled = rs(mu * refined, 16);
      value = rs(mu * scaled, shift - 5);
      if (value < 0) return 0;
      if (value > longint'(TermMax22)) return TermMax22;
      return 32'(value);
    endfunction

    // Equalizer of one lane: x (LSB 2^-13) of the users from the lane's W rows and y vector.
    // Columns from `users` on, interference columns included, are masked and give x = 0 with
    // no MAC, no gated count and no event. Gating is off in the FR1 build.
    function void eq_lane(input int users, input int unsigned thr_data,
                          input int unsigned thr_matrix, input shortint yr[Antennas],
                          input shortint yi[Antennas], input shortint wr[Antennas][MaxUsers],
                          input shortint wi[Antennas][MaxUsers], output shortint xr[MaxUsers],
                          output shortint xi[MaxUsers], output int sat, output int gated);
      events   = 0;
      gated    = 0;
      counting = 1'b1;
      for (int u = 0; u < MaxUsers; u++) begin
        longint acc_re = 0;
        longint acc_im = 0;
        if (u >= users) begin
          xr[u] = 0;
          xi[u] = 0;
          continue;
        end
        for (int b = 0; b < Antennas; b++) begin
          longint p_re, p_im;
          longint mag_y = max_value(abs1(longint'(yr[b])), abs1(longint'(yi[b])));
          longint mag_w = max_value(abs1(longint'(wr[b][u])), abs1(longint'(wi[b][u])));
          if (!fr1 && mag_y < longint'(thr_data) && mag_w < longint'(thr_matrix)) begin
            gated++;
            continue;
          end
          vp_mul(longint'(wr[b][u]), longint'(wi[b][u]), longint'(yr[b]), longint'(yi[b]), p_re,
                 p_im);
          acc_re += p_re;
          acc_im += p_im;
        end
        xr[u] = shortint'(sat_s(rs(acc_re, 10), 16));
        xi[u] = shortint'(sat_s(rs(acc_im, 10), 16));
      end
      sat = events;
    endfunction

    // LLR unit of one lane: llr[u][q] for q < qm[u], and the unbiased estimate z (LSB 2^-13).
    // Users with a bits-per-symbol value other than 2, 4, 6 or 8 get zero LLRs. Saturations
    // are counted for users below `users` only.
    function void llr_lane(
        input int users, input int qm[MaxUsers], input shortint xr[MaxUsers],
        input shortint xi[MaxUsers], input int unsigned inv_bias[MaxUsers],
        input int unsigned sinr[MaxUsers], output byte llr[MaxUsers][MaxBitsPerSymbol],
        output shortint zr[MaxUsers], output shortint zi[MaxUsers], output int sat);
      events = 0;
      for (int u = 0; u < MaxUsers; u++) begin
        longint z_re, z_im, v_re, v_im, g;
        int bits = qm[u];
        int per_axis;
        int modulation;
        counting = (u < users);
        for (int q = 0; q < MaxBitsPerSymbol; q++) llr[u][q] = 0;
        z_re  = sat_s(rs(longint'(xr[u]) * longint'(inv_bias[u]), 12), 16);
        z_im  = sat_s(rs(longint'(xi[u]) * longint'(inv_bias[u]), 12), 16);
        zr[u] = shortint'(z_re);
        zi[u] = shortint'(z_im);
        if (bits != 2 && bits != 4 && bits != 6 && bits != 8) continue;
        modulation = bits / 2 - 1;
        per_axis = bits / 2;
        v_re = sat_s(rs(z_re * c_q[modulation], 15), 16);
        v_im = sat_s(rs(z_im * c_q[modulation], 15), 16);
        g = rs(longint'(sinr[u]) * k_q[modulation], 14);
        for (int axis = 0; axis < 2; axis++) begin
          longint t = (axis == 0) ? v_re : v_im;
          for (int k = 0; k < per_axis; k++) begin
            if (k > 0) t = (longint'(1) <<< (per_axis - k + 10)) - abs_value(t);
            llr[u][2*k+axis] = byte'(sat_s(rs(t * g, 14), 8));
          end
        end
      end
      counting = 1'b1;
      sat = events;
    endfunction

    // LLR unit of one lane in a soft-input frame: xs = sat_s(x - cancel, 16) in place of x and
    // the per-element SINR in place of the interpolated term. Saturations of xs are counted
    // for users below `users` beside those of llr_lane().
    function void llr_lane_soft(
        input int users, input int qm[MaxUsers], input shortint xr[MaxUsers],
        input shortint xi[MaxUsers], input longint cancel_re[MaxUsers],
        input longint cancel_im[MaxUsers], input int unsigned inv_bias[MaxUsers],
        input int unsigned sinr[MaxUsers], output byte llr[MaxUsers][MaxBitsPerSymbol],
        output shortint zr[MaxUsers], output shortint zi[MaxUsers], output int sat);
      shortint xs_re[MaxUsers];
      shortint xs_im[MaxUsers];
      int xs_sat;
      int rest_sat;
      events = 0;
      for (int u = 0; u < MaxUsers; u++) begin
        counting = (u < users);
        xs_re[u] = shortint'(sat_s(longint'(xr[u]) - cancel_re[u], 16));
        xs_im[u] = shortint'(sat_s(longint'(xi[u]) - cancel_im[u], 16));
      end
      counting = 1'b1;
      xs_sat = events;
      llr_lane(users, qm, xs_re, xs_im, inv_bias, sinr, llr, zr, zi, rest_sat);
      sat = xs_sat + rest_sat;
    endfunction

    // the same for user u alone, with the user's count of events
    function void llr_user_soft(input int qm, input bit active, input shortint xr,
                                input shortint xi, input longint cancel_re,
                                input longint cancel_im, input int unsigned inv_bias,
                                input int unsigned sinr, output byte llr[MaxBitsPerSymbol],
                                output shortint zr, output shortint zi, output int sat);
      int qms[MaxUsers];
      shortint xrs[MaxUsers], xis[MaxUsers], zrs[MaxUsers], zis[MaxUsers];
      longint crs[MaxUsers], cis[MaxUsers];
      int unsigned inv[MaxUsers], sinrs[MaxUsers];
      byte llrs[MaxUsers][MaxBitsPerSymbol];
      foreach (qms[u]) begin
        qms[u] = (u == 0) ? qm : 0;
        xrs[u] = (u == 0) ? xr : 0;
        xis[u] = (u == 0) ? xi : 0;
        crs[u] = (u == 0) ? cancel_re : 0;
        cis[u] = (u == 0) ? cancel_im : 0;
        inv[u] = (u == 0) ? inv_bias : 0;
        sinrs[u] = (u == 0) ? sinr : 0;
      end
      llr_lane_soft(active ? 1 : 0, qms, xrs, xis, crs, cis, inv, sinrs, llrs, zrs, zis, sat);
      llr = llrs[0];
      zr = zrs[0];
      zi = zis[0];
    endfunction

    // precisions r[u] of the header at `prior_base`, u16 at byte 2u
    function void precisions(input lup_mem_image mem, input longint unsigned prior_base,
                             output int unsigned precision[MaxUsers]);
      foreach (precision[u]) precision[u] = 32'(mem.read_word(prior_base + longint'(2 * u), 2));
    endfunction

    // check of the prior header: 0 or the code of check 0x0F
    function int header_error(lup_mem_image mem, longint unsigned prior_base, int users);
      int unsigned precision[MaxUsers];
      precisions(mem, prior_base, precision);
      foreach (precision[u]) begin
        if (u < users && precision[u] < PrecisionOne) return CheckPriorHeader;
        if (u >= users && precision[u] != 0) return CheckPriorHeader;
      end
      for (int i = 2 * MaxUsers; i < int'(PriorHeaderSize); i++)
      if (mem.read8(prior_base + longint'(i)) != 0) return CheckPriorHeader;
      return 0;
    endfunction

    // the descriptor passes its checks and takes soft input, so its header is read
    function bit reads_header(lup_mem_image mem, longint unsigned addr);
      lup_job_desc d = new();
      if (desc_error(mem, addr) != 0) return 1'b0;
      d.read_from(mem, addr);
      return soft_build && d.soft_input();
    endfunction

    // Outcome of the checks of a job: the descriptor's code, or check 0x0F on its header,
    // or 0 when the job runs.
    function int job_error(lup_mem_image mem, longint unsigned addr);
      lup_job_desc d = new();
      int code = desc_error(mem, addr);
      if (code != 0 || !reads_header(mem, addr)) return code;
      d.read_from(mem, addr);
      return header_error(mem, d.prior_base, d.users);
    endfunction

    // reads one 64-antenna vector
    protected function void read_vector(input lup_mem_image mem, input longint unsigned addr,
                                        output shortint vr[Antennas], output shortint vi[Antennas]);
      for (int b = 0; b < Antennas; b++) mem.read_cplx(addr + longint'(4 * b), vr[b], vi[b]);
    endfunction

    // a region of `length` bytes from `base` ends at or above 2^48
    protected function bit beyond_limit(bit [127:0] base, bit [127:0] length);
      return base + length - 1 >= (128'(1) << AddressBits);
    endfunction

    // Checks of the descriptor at `addr`, in the order of their codes: the smallest failing
    // code, or 0 when the job may start.
    function int desc_error(lup_mem_image mem, longint unsigned addr);
      byte unsigned raw[DescBytes];
      lup_job_desc d = new();
      bit [127:0] h_bytes;
      bit [127:0] symbol_bytes;
      bit [127:0] last_symbol;
      foreach (raw[i]) raw[i] = mem.read8(addr + longint'(i));
      d.unpack(raw);

      if (d.users == 0 || d.users + d.interferers > int'(MaxUsers)) return CheckUsers;
      if (d.symbols == 0 || d.symbols > int'(JobMaxSymbols)) return CheckSymbols;
      if (d.nsc % SubcarrierStep != 0 || d.nsc < int'(SubcarrierStep) ||
          d.nsc > int'(JobMaxSubcarriers))
        return CheckSubcarriers;
      if (d.stride != 5 && d.stride != 15) return CheckStride;
      if (d.mode > 1 || (d.mode == 1 && fr1)) return CheckMode;
      for (int u = 0; u < int'(MaxUsers); u++) begin
        bit known = d.qm[u] == 2 || d.qm[u] == 4 || d.qm[u] == 6 || d.qm[u] == 8;
        if ((u < d.users) ? !known : d.qm[u] != 0) return CheckBitsPerSymbol;
      end

      // regions, the matrix region covering every column of every basepoint of every set
      h_bytes = 128'(d.h_bytes());
      symbol_bytes = 128'(d.nsc) * VectorBytes;
      last_symbol = 128'(d.y_base) + 128'(d.symbols - 1) * 128'(d.y_pitch);
      if (d.h_base % RegionAlign != 0 || beyond_limit(d.h_base, h_bytes)) return CheckHBase;
      if (d.y_base % RegionAlign != 0 || beyond_limit(d.y_base, symbol_bytes)) return CheckYBase;
      if (d.y_pitch % RegionAlign != 0 || beyond_limit(last_symbol, symbol_bytes))
        return CheckYPitch;
      for (int u = 0; u < d.users; u++)
      if (beyond_limit(d.llr_base[u], 128'(d.llr_bytes(u)))) return CheckLlrBase;
      for (int u = 0; u < d.users; u++) begin
        longint unsigned end_u = d.llr_base[u] + d.llr_bytes(u);
        for (int v = u + 1; v < d.users; v++) begin
          longint unsigned end_v = d.llr_base[v] + d.llr_bytes(v);
          if (d.llr_base[u] < end_v && d.llr_base[v] < end_u) return CheckLlrOverlap;
        end
      end

      // the options' reserved bits (bit 0 too without BUILD.SOFT), the second word of bits per
      // symbol in the 8-user builds, the reserved bits of the set starts and the tails
      if ((d.options & ~OptionSoftInput) != 0) return CheckReserved;
      if (d.soft_input() && !soft_build) return CheckReserved;
      if (MaxUsers <= QmWordUsers)
        for (int i = 'h34; i < SetStartsOffset; i++) if (raw[i] != 0) return CheckReserved;
      if ((d.set_starts & SetStartsReserved) != 0) return CheckReserved;
      for (int i = 'h40 + 8 * MaxUsers; i < DescBytes; i++) if (raw[i] != 0) return CheckReserved;

      for (int s = d.symbols; s < int'(JobSymbols); s++) if (d.set_starts[s]) return CheckSetStarts;

      if (d.soft_input()) begin
        if (d.prior_base % RegionAlign != 0 || beyond_limit(d.prior_base, 128'(d.prior_bytes())))
          return CheckPriorBase;
      end else if (d.prior_base != 0) begin
        return CheckPriorBase;
      end
      return 0;
    endfunction

    // soft symbols of every user at symbol s, subcarrier k, from the job's prior words
    function void soft_symbols(input lup_job_desc d, input lup_mem_image mem, input int s,
                               input int k, output shortint xh_re[MaxUsers],
                               output shortint xh_im[MaxUsers], output int unsigned e[MaxUsers]);
      for (int j = 0; j < MaxUsers; j++) begin
        byte prior[MaxBitsPerSymbol];
        foreach (prior[q]) prior[q] = 0;
        if (j < d.users)
          for (int q = 0; q < d.qm[j]; q++) prior[q] = byte'(mem.read8(d.prior_addr(j, s, k, q)));
        if (j < d.users) soft_map(d.qm[j], prior, xh_re[j], xh_im[j], e[j]);
        else begin
          xh_re[j] = 0;
          xh_im[j] = 0;
          e[j] = 0;
        end
      end
    endfunction

    function lup_ref_result run_job(lup_job_desc d, lup_mem_image mem);
      lup_ref_result res = new();
      int users = d.users;
      int columns = d.users + d.interferers;
      int nsc = d.nsc;
      int groups = (nsc + Lanes - 1) / Lanes;
      bit beamspace = !fr1 && d.mode == 1;
      int unsigned thr_data = fr1 ? 0 : d.thr_data;
      int unsigned thr_matrix = fr1 ? 0 : d.thr_matrix;
      int basepoint = 0;
      longint set_pitch = longint'(d.basepoints()) * longint'(columns) * VectorBytes;
      shortint bwr[BasepointUnits][Antennas][MaxUsers];
      shortint bwi[BasepointUnits][Antennas][MaxUsers];
      int unsigned binv[BasepointUnits][MaxUsers];
      int unsigned bsinr[BasepointUnits][MaxUsers];
      shortint lwr[Lanes][Antennas][MaxUsers];
      shortint lwi[Lanes][Antennas][MaxUsers];
      int unsigned linv[Lanes][MaxUsers];
      int unsigned lsinr[Lanes][MaxUsers];
      bit soft_job = d.soft_input();
      int unsigned precision[MaxUsers];
      longint loadings[MaxUsers];
      shortint bt_re[BasepointUnits][MaxUsers][MaxUsers];
      shortint bt_im[BasepointUnits][MaxUsers][MaxUsers];
      int unsigned bn[BasepointUnits][MaxUsers];
      int lane_unit_a[Lanes];
      int lane_unit_b[Lanes];
      int lane_c[Lanes];

      foreach (precision[u]) precision[u] = PrecisionOne;
      if (soft_job) precisions(mem, d.prior_base, precision);
      job_loadings(users, columns, d.noise_var, soft_job, precision, loadings);

      for (int u = 0; u < MaxUsers; u++) begin
        int entries = (u < users) ? d.symbols * nsc * d.qm[u] : 0;
        int estimates = (u < users) ? d.symbols * nsc : 0;
        for (int i = 0; i < entries; i++) res.llr[u].push_back(0);
        for (int i = 0; i < estimates; i++) begin
          res.z_re[u].push_back(0.0);
          res.z_im[u].push_back(0.0);
        end
      end

      // Group-segments: the groups in frequency order and the sets of a group in symbol order.
      // Set d takes its own H at the group's basepoints for its own symbols.
      for (int g = 0; g < groups; g++) begin
        int valid_lanes = (nsc - Lanes * g < Lanes) ? nsc - Lanes * g : Lanes;

        for (int set = 0; set < d.sets(); set++) begin
          int first = d.set_first_symbol(set);
          int last = first + d.set_symbols(set) - 1;
          longint unsigned set_base = d.h_base + longint'(set) * set_pitch;

          // basepoints in frequency order
          for (int lane = 0; lane < valid_lanes; lane += d.stride) begin
            int unit = lane / UnitLaneStep;
            longint p = longint'(basepoint + lane / d.stride);
            shortint hr[Antennas][MaxUsers];
            shortint hi[Antennas][MaxUsers];
            int sat, floors;
            foreach (hr[b, u]) begin
              hr[b][u] = 0;
              hi[b][u] = 0;
            end
            for (int c = 0; c < columns; c++) begin
              shortint xr[Antennas], xi[Antennas], yr[Antennas], yi[Antennas];
              read_vector(mem, set_base + (p * columns + longint'(c)) * VectorBytes, xr, xi);
              fft64(beamspace, xr, xi, yr, yi, sat);
              res.fft_saturations += longint'(sat);
              for (int b = 0; b < Antennas; b++) begin
                hr[b][c] = yr[b];
                hi[b][c] = yi[b];
              end
            end
            bpu_soft(users, columns, d.noise_var, loadings, soft_job, hr, hi, bwr[unit], bwi[unit],
                     binv[unit], bsinr[unit], bt_re[unit], bt_im[unit], bn[unit], sat, floors);
            res.bpu_saturations += longint'(sat);
            res.floors += longint'(floors);
            res.matrices++;
          end

          for (int lane = 0; lane < valid_lanes; lane++) begin
            interp(d.stride, valid_lanes, lane, bwr, bwi, binv, bsinr, lwr[lane], lwi[lane],
                   linv[lane], lsinr[lane]);
            lane_weight(d.stride, valid_lanes, lane, lane_unit_a[lane], lane_unit_b[lane],
                        lane_c[lane]);
          end

          // data symbols of the set
          for (int s = first; s <= last; s++) begin
            for (int lane = 0; lane < valid_lanes; lane++) begin
              int k = Lanes * g + lane;
              int sat, gated;
              shortint xr[Antennas], xi[Antennas], yr[Antennas], yi[Antennas];
              shortint er[MaxUsers], ei[MaxUsers], zr[MaxUsers], zi[MaxUsers];
              byte llr[MaxUsers][MaxBitsPerSymbol];
              read_vector(mem, d.y_addr(s, k), xr, xi);
              fft64(beamspace, xr, xi, yr, yi, sat);
              res.fft_saturations += longint'(sat);
              eq_lane(users, thr_data, thr_matrix, yr, yi, lwr[lane], lwi[lane], er, ei, sat,
                      gated);
              res.eq_saturations += longint'(sat);
              res.gated += longint'(gated);
              if (soft_job) begin
                shortint xh_re[MaxUsers], xh_im[MaxUsers];
                int unsigned e[MaxUsers];
                longint cancel_re[MaxUsers], cancel_im[MaxUsers];
                int unsigned sinr[MaxUsers];
                int unit_a = lane_unit_a[lane];
                int unit_b = lane_unit_b[lane];
                soft_symbols(d, mem, s, k, xh_re, xh_im, e);
                for (int u = 0; u < MaxUsers; u++) begin
                  longint npi;
                  int none;
                  cancel_re[u] = 0;
                  cancel_im[u] = 0;
                  sinr[u] = 0;
                  if (u >= users) continue;
                  cancel_user(users, u, lane_c[lane], bt_re[unit_a][u], bt_im[unit_a][u],
                              bn[unit_a][u], bt_re[unit_b][u], bt_im[unit_b][u], bn[unit_b][u],
                              xh_re, xh_im, e, cancel_re[u], cancel_im[u], npi, none);
                  sinr[u] = element_sinr(longint'(lsinr[lane][u]), npi);
                end
                llr_lane_soft(users, d.qm, er, ei, cancel_re, cancel_im, linv[lane], sinr, llr, zr,
                              zi, sat);
              end else begin
                llr_lane(users, d.qm, er, ei, linv[lane], lsinr[lane], llr, zr, zi, sat);
              end
              res.llr_saturations += longint'(sat);
              for (int u = 0; u < users; u++) begin
                int base = (s * nsc + k) * d.qm[u];
                for (int q = 0; q < d.qm[u]; q++) res.llr[u][base+q] = llr[u][q];
                res.z_re[u][s*nsc+k] = real'(zr[u]) / 8192.0;
                res.z_im[u][s*nsc+k] = real'(zi[u]) / 8192.0;
              end
            end
          end
        end
        basepoint += d.group_basepoints(g);
      end
      res.saturations = res.fft_saturations + res.bpu_saturations + res.eq_saturations +
          res.llr_saturations;
      return res;
    endfunction

  endclass

endpackage
