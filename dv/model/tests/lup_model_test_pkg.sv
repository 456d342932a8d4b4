package lup_model_test_pkg;

  localparam int unsigned Antennas = lup_dv_pkg::Antennas;
  localparam int unsigned MaxUsers = lup_dv_pkg::MaxUsers;
  localparam real Pi = 3.14159265358979323846;

  function automatic void seed_random();
    int unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
  endfunction

  function automatic lup_dv_pkg::lup_job_desc shaped_desc(int users, int interferers, int symbols,
                                                          int stride, int mode, int nsc,
                                                          int unsigned noise_var);
    lup_dv_pkg::lup_job_desc d = new();
    d.users = users;
    d.interferers = interferers;
    d.symbols = symbols;
    d.stride = stride;
    d.mode = mode;
    d.nsc = nsc;
    d.noise_var = noise_var;
    return d;
  endfunction

  function automatic void finish_test(int errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  endfunction

  // uniform in (0, 1)
  function automatic real uniform();
    return (real'($urandom) + 1.0) / 4294967297.0;
  endfunction

  // standard normal, Box-Muller
  function automatic real gauss();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(2.0 * Pi * uniform());
  endfunction

  function automatic real abs_real(real v);
    return (v < 0.0) ? -v : v;
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'($urandom % 32'(high - low + 1));
  endfunction

  function automatic shortint to_s16(real v);
    real r = $floor(v + 0.5);
    if (r > 32767.0) r = 32767.0;
    if (r < -32768.0) r = -32768.0;
    return shortint'(int'(r));
  endfunction

  // squared normalization of each QAM order: 2, 10, 42, 170
  function automatic real qam_energy(int bits);
    case (bits)
      2: return 2.0;
      4: return 10.0;
      6: return 42.0;
      default: return 170.0;
    endcase
  endfunction

  // constellation point of 3GPP TS 38.211 section 5.1 (bit i of `symbol_bits` is b(i)),
  // unnormalized on the odd-integer grid
  function automatic void nr_point_grid(input int bits, input int symbol_bits, output real re,
                                        output real im);
    real sign[8];
    for (int i = 0; i < 8; i++) sign[i] = symbol_bits[i] ? -1.0 : 1.0;
    case (bits)
      2: begin
        re = sign[0];
        im = sign[1];
      end
      4: begin
        re = sign[0] * (2.0 - sign[2]);
        im = sign[1] * (2.0 - sign[3]);
      end
      6: begin
        re = sign[0] * (4.0 - sign[2] * (2.0 - sign[4]));
        im = sign[1] * (4.0 - sign[3] * (2.0 - sign[5]));
      end
      default: begin
        re = sign[0] * (8.0 - sign[2] * (4.0 - sign[4] * (2.0 - sign[6])));
        im = sign[1] * (8.0 - sign[3] * (4.0 - sign[5] * (2.0 - sign[7])));
      end
    endcase
  endfunction

  function automatic void nr_point(input int bits, input int symbol_bits, output real re,
                                   output real im);
    real scale = 1.0 / $sqrt(qam_energy(bits));
    nr_point_grid(bits, symbol_bits, re, im);
    re *= scale;
    im *= scale;
  endfunction

  // LMMSE matrix W = (H^H H + n0 I)^-1 H^H in double precision, w[u][b]
  function automatic void lmmse(
      input int users, input real hr[Antennas][MaxUsers], input real hi[Antennas][MaxUsers],
      input real n0, output real wr[MaxUsers][Antennas], output real wi[MaxUsers][Antennas]);
    // augmented system [G | H^H], users x (users + antennas)
    real mr[MaxUsers][MaxUsers+Antennas];
    real mi[MaxUsers][MaxUsers+Antennas];
    int columns = MaxUsers + Antennas;
    foreach (mr[i, j]) begin
      mr[i][j] = 0.0;
      mi[i][j] = 0.0;
    end
    for (int i = 0; i < users; i++) begin
      for (int j = 0; j < users; j++) begin
        for (int b = 0; b < Antennas; b++) begin
          mr[i][j] += hr[b][i] * hr[b][j] + hi[b][i] * hi[b][j];
          mi[i][j] += hr[b][i] * hi[b][j] - hi[b][i] * hr[b][j];
        end
      end
      mr[i][i] += n0;
      for (int b = 0; b < Antennas; b++) begin
        mr[i][MaxUsers+b] = hr[b][i];
        mi[i][MaxUsers+b] = -hi[b][i];
      end
    end

    // Gauss-Jordan with partial pivoting
    for (int col = 0; col < users; col++) begin
      int best = col;
      real pr, pi, den;
      for (int i = col + 1; i < users; i++)
      if (mr[i][col] ** 2 + mi[i][col] ** 2 > mr[best][col] ** 2 + mi[best][col] ** 2) best = i;
      for (int j = 0; j < columns; j++) begin
        real tr = mr[col][j];
        real ti = mi[col][j];
        mr[col][j]  = mr[best][j];
        mi[col][j]  = mi[best][j];
        mr[best][j] = tr;
        mi[best][j] = ti;
      end
      den = mr[col][col] ** 2 + mi[col][col] ** 2;
      pr  = mr[col][col] / den;
      pi  = -mi[col][col] / den;
      for (int j = 0; j < columns; j++) begin
        real tr = mr[col][j] * pr - mi[col][j] * pi;
        real ti = mr[col][j] * pi + mi[col][j] * pr;
        mr[col][j] = tr;
        mi[col][j] = ti;
      end
      for (int i = 0; i < users; i++) begin
        real fr, fi;
        if (i == col) continue;
        fr = mr[i][col];
        fi = mi[i][col];
        for (int j = 0; j < columns; j++) begin
          mr[i][j] -= fr * mr[col][j] - fi * mi[col][j];
          mi[i][j] -= fr * mi[col][j] + fi * mr[col][j];
        end
      end
    end

    foreach (wr[u, b]) begin
      wr[u][b] = (u < users) ? mr[u][MaxUsers+b] : 0.0;
      wi[u][b] = (u < users) ? mi[u][MaxUsers+b] : 0.0;
    end
  endfunction

  // IRC filter from its definition, W = Hu^H (Hu Hu^H + Hi Hi^H + n0 I)^-1 with the users in
  // columns 0 to users - 1 and the interference vectors up to columns - 1, w[u][b]
  function automatic void irc_filter(
      input int users, input int columns, input real hr[Antennas][MaxUsers],
      input real hi[Antennas][MaxUsers], input real n0, output real wr[MaxUsers][Antennas],
      output real wi[MaxUsers][Antennas]);
    // augmented system [R | Hu], antennas x (antennas + users)
    real mr[Antennas][Antennas+MaxUsers];
    real mi[Antennas][Antennas+MaxUsers];
    int width = Antennas + MaxUsers;
    foreach (mr[a, j]) begin
      mr[a][j] = 0.0;
      mi[a][j] = 0.0;
    end
    for (int a = 0; a < Antennas; a++) begin
      for (int b = 0; b < Antennas; b++) begin
        for (int c = 0; c < columns; c++) begin
          mr[a][b] += hr[a][c] * hr[b][c] + hi[a][c] * hi[b][c];
          mi[a][b] += hi[a][c] * hr[b][c] - hr[a][c] * hi[b][c];
        end
      end
      mr[a][a] += n0;
      for (int u = 0; u < users; u++) begin
        mr[a][Antennas+u] = hr[a][u];
        mi[a][Antennas+u] = hi[a][u];
      end
    end

    // Gauss-Jordan; R is Hermitian positive definite, so no pivoting is needed
    for (int col = 0; col < Antennas; col++) begin
      real den = mr[col][col] ** 2 + mi[col][col] ** 2;
      real pr = mr[col][col] / den;
      real pi = -mi[col][col] / den;
      for (int j = 0; j < width; j++) begin
        real tr = mr[col][j] * pr - mi[col][j] * pi;
        real ti = mr[col][j] * pi + mi[col][j] * pr;
        mr[col][j] = tr;
        mi[col][j] = ti;
      end
      for (int a = 0; a < Antennas; a++) begin
        real fr, fi;
        if (a == col) continue;
        fr = mr[a][col];
        fi = mi[a][col];
        for (int j = 0; j < width; j++) begin
          mr[a][j] -= fr * mr[col][j] - fi * mi[col][j];
          mi[a][j] -= fr * mi[col][j] + fi * mr[col][j];
        end
      end
    end

    // R^-1 Hu is W^H
    foreach (wr[u, b]) begin
      wr[u][b] = (u < users) ? mr[b][Antennas+u] : 0.0;
      wi[u][b] = (u < users) ? -mi[b][Antennas+u] : 0.0;
    end
  endfunction

  // operators of the number format and terms of the bias engine, formed by the benches

  function automatic longint round_shift(longint x, int k);
    if (k <= 0) return x <<< (-k);
    return (x + (longint'(1) <<< (k - 1))) >>> k;
  endfunction

  function automatic longint clip_s16(longint x);
    return (x > 32767) ? 32767 : (x < -32768) ? -32768 : x;
  endfunction

  function automatic void bench_vp(input longint re, input longint im, input int top,
                                   output longint mant_re, output longint mant_im,
                                   output int exponent);
    exponent = 0;
    while (exponent < top && ((re >>> exponent) < -2048 || (re >>> exponent) > 2047 ||
                              (im >>> exponent) < -2048 || (im >>> exponent) > 2047))
    exponent++;
    mant_re = re >>> exponent;
    mant_im = im >>> exponent;
  endfunction

  // (T, p) of the reciprocal of x >= 1, with its own seed table
  function automatic void bench_recip(input longint x, output longint refined, output int shift);
    longint normalized, seed_value, residual;
    shift = 0;
    for (int i = 0; i < 63; i++) if (x[i]) shift = i;
    normalized = x <<< (15 - shift);
    seed_value = longint'($floor(16777216.0 / (real'((normalized >> 7) & 255) + 256.5) + 0.5));
    residual = (longint'(1) <<< 32) - normalized * seed_value;
    refined = round_shift(seed_value * residual, 24);
  endfunction

  // mu before its clamp (LSB 2^-16) and the gain x (LSB 2^-12) of user u's row on the sum of
  // the other columns below `columns`
  function automatic void bench_gain(
      input int columns, input int u, input shortint hr[Antennas][MaxUsers],
      input shortint hi[Antennas][MaxUsers], input shortint wr[Antennas][MaxUsers],
      input shortint wi[Antennas][MaxUsers], output longint mu_raw, output longint x_re,
      output longint x_im);
    longint mu_acc = 0, acc_re = 0, acc_im = 0;
    for (int b = 0; b < Antennas; b++) begin
      longint mw_re, mw_im, mh_re, mh_im, mg_re, mg_im, g_re = 0, g_im = 0;
      int ew, eh, eg;
      for (int j = 0; j < columns; j++) begin
        if (j == u) continue;
        g_re += hr[b][j];
        g_im += hi[b][j];
      end
      bench_vp(wr[b][u], wi[b][u], 7, mw_re, mw_im, ew);
      bench_vp(hr[b][u], hi[b][u], 7, mh_re, mh_im, eh);
      bench_vp(g_re, g_im, 8, mg_re, mg_im, eg);
      mu_acc += (mw_re * mh_re - mw_im * mh_im) <<< (ew + eh);
      acc_re += (mw_re * mg_re - mw_im * mg_im) <<< (ew + eg);
      acc_im += (mw_re * mg_im + mw_im * mg_re) <<< (ew + eg);
    end
    mu_raw = round_shift(mu_acc, 7);
    x_re   = clip_s16(round_shift(acc_re, 11));
    x_im   = clip_s16(round_shift(acc_im, 11));
  endfunction

  // the inverse bias, LSB 2^-12
  function automatic longint bench_inv_bias(longint mu);
    longint refined, value;
    int shift;
    bench_recip(mu, refined, shift);
    value = round_shift(refined, shift - 5);
    return (value > 65535) ? 65535 : value;
  endfunction

  // the SINR term mu / (1 - mu) of a job without soft input, LSB 2^-6
  function automatic longint bench_sinr_term(longint mu);
    longint refined;
    int shift;
    bench_recip(65536 - mu, refined, shift);
    return round_shift(mu * refined, 17 + shift);
  endfunction

  // rows of a line-of-sight user of sin(angle) `sine` at the nominal entry amplitude, with an
  // estimation error of variance N0
  function automatic void los_column(input int u, input real sine, input int unsigned noise_var,
                                     inout shortint hr[Antennas][MaxUsers],
                                     inout shortint hi[Antennas][MaxUsers]);
    real phase = 2.0 * Pi * uniform();
    real error = $sqrt(real'(noise_var) / 2.0);
    for (int b = 0; b < Antennas; b++) begin
      real angle = Pi * real'(b) * sine + phase;
      hr[b][u] = to_s16(512.0 * $cos(angle) + gauss() * error);
      hi[b][u] = to_s16(512.0 * $sin(angle) + gauss() * error);
    end
  endfunction

endpackage
