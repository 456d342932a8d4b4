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

  // variable-point operand: 12-bit mantissas with one shared exponent
  function automatic void to_vp(input longint re, input longint im, output longint mant_re,
                                output longint mant_im, output int exponent);
    exponent = 0;
    while (exponent < 7 &&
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

    // Cholesky state of the last bpu() call, for the self-checks
    longint last_r[MaxUsers];
    longint last_pivot[MaxUsers];

    protected int events;
    protected bit counting;

    function new(bit fr1_build);
      int c2[Modulations] = '{2, 10, 42, 170};
      fr1 = fr1_build;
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

    // reciprocal of a u16 value x >= 1: 1 / x ~ refined * 2^-(shift + 7), refined u24 LSB 2^-22
    function void recip(input longint x, output longint refined, output int shift);
      longint normalized;
      longint seed_value;
      longint residual;
      shift = msb(x);
      normalized = x <<< (15 - shift);
      seed_value = recip_table[int'((normalized>>7)&255)];
      residual = (longint'(1) <<< 32) - normalized * seed_value;
      refined = rs(seed_value * residual, 24);
    endfunction

    // bias engine of one basepoint: inverse bias (LSB 2^-12) and SINR term (LSB 2^-6)
    function void bias_engine(
        input int users, input shortint wr[Antennas][MaxUsers],
        input shortint wi[Antennas][MaxUsers], input shortint hr[Antennas][MaxUsers],
        input shortint hi[Antennas][MaxUsers], output int unsigned inv_bias[MaxUsers],
        output int unsigned sinr[MaxUsers], output int sat);
      events = 0;
      for (int u = 0; u < MaxUsers; u++) begin
        longint mu_acc = 0;
        longint mu;
        longint recip_mu;
        longint recip_rest;
        longint sinr_value;
        int shift;
        int shift_q;
        counting = (u < users);
        inv_bias[u] = 0;
        sinr[u] = 0;
        if (u >= users) continue;
        for (int b = 0; b < Antennas; b++) begin
          mu_acc += vp_mul_re(longint'(wr[b][u]), longint'(wi[b][u]), longint'(hr[b][u]),
                              longint'(hi[b][u]));
        end
        // the clamp removes rounding error only and is not a saturation event
        mu = rs(mu_acc, 7);
        if (mu < 1) mu = 1;
        if (mu > MuMax) mu = MuMax;
        recip(mu, recip_mu, shift);
        inv_bias[u] = 32'(sat_u(rs(recip_mu, shift - 5), 16));
        recip(65536 - mu, recip_rest, shift_q);
        sinr_value = rs(mu * recip_rest, 17 + shift_q);
        if (sinr_value >= (longint'(1) <<< SinrBits))
          $error("sinr term %0d of mu %0d exceeds %0d bits", sinr_value, mu, SinrBits);
        sinr[u] = 32'(sinr_value);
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
      longint ar[MaxUsers][MaxUsers];
      longint ai[MaxUsers][MaxUsers];
      longint lr[MaxUsers][MaxUsers];
      longint li[MaxUsers][MaxUsers];
      longint r[MaxUsers];
      int bias_sat;
      int matrix_sat;

      events = 0;
      floors = 0;
      foreach (lr[i, j]) begin
        lr[i][j] = 0;
        li[i][j] = 0;
      end

      // gram and regularization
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
              g_re += longint'(noise_var);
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

      // cholesky
      for (int j = 0; j < MaxUsers; j++) begin
        longint d = ar[j][j];
        if (d < 64) begin
          d = 64;
          if (j < columns) floors++;
        end
        last_pivot[j] = d;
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

      // forward and back substitution per antenna row
      for (int b = 0; b < Antennas; b++) begin
        longint zr  [MaxUsers];
        longint zi  [MaxUsers];
        longint w_re[MaxUsers];
        longint w_im[MaxUsers];
        for (int i = 0; i < MaxUsers; i++) begin
          longint acc_re, acc_im;
          counting = (i < columns);
          acc_re   = sat_s(longint'(hr[b][i]) <<< 8, 24);
          acc_im   = sat_s((-longint'(hi[b][i])) <<< 8, 24);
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
          longint acc_re = zr[i] <<< 4;
          longint acc_im = zi[i] <<< 4;
          counting = (i < columns);
          for (int k = MaxUsers - 1; k > i; k--) begin
            longint p_re = lr[k][i] * w_re[k] + li[k][i] * w_im[k];
            longint p_im = lr[k][i] * w_im[k] - li[k][i] * w_re[k];
            acc_re = sat_s(acc_re - rs(p_re, 20), 24);
            acc_im = sat_s(acc_im - rs(p_im, 20), 24);
          end
          w_re[i]  = sat_s(rs(acc_re * r[i], 17), 24);
          w_im[i]  = sat_s(rs(acc_im * r[i], 17), 24);
          wr[b][i] = shortint'(sat_s(rs(w_re[i], 6), 16));
          wi[b][i] = shortint'(sat_s(rs(w_im[i], 6), 16));
        end
      end
      counting   = 1'b1;
      matrix_sat = events;

      bias_engine(users, wr, wi, hr, hi, inv_bias, sinr, bias_sat);
      sat = matrix_sat + bias_sat;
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

      // byte 0x07, the second word of bits per symbol in the 8-user builds, the reserved bits of
      // the set starts and the tails
      if (raw['h07] != 0) return CheckReserved;
      for (int i = (MaxUsers > QmWordUsers) ? 'h38 : 'h34; i < 'h40; i++)
      if ((i < SetStartsOffset || i > SetStartsOffset + 1) && raw[i] != 0) return CheckReserved;
      if ((d.set_starts & SetStartsReserved) != 0) return CheckReserved;
      for (int i = 'h40 + 8 * MaxUsers; i < DescBytes; i++) if (raw[i] != 0) return CheckReserved;

      for (int s = d.symbols; s < int'(JobSymbols); s++) if (d.set_starts[s]) return CheckSetStarts;
      return 0;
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
            bpu(users, columns, d.noise_var, hr, hi, bwr[unit], bwi[unit], binv[unit], bsinr[unit],
                sat, floors);
            res.bpu_saturations += longint'(sat);
            res.floors += longint'(floors);
            res.matrices++;
          end

          for (int lane = 0; lane < valid_lanes; lane++)
          interp(d.stride, valid_lanes, lane, bwr, bwi, binv, bsinr, lwr[lane], lwi[lane],
                 linv[lane], lsinr[lane]);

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
              llr_lane(users, d.qm, er, ei, linv[lane], lsinr[lane], llr, zr, zi, sat);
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
