module lup_model_llr_tb;

  import lup_model_pkg::*;
  import lup_model_test_pkg::*;

  lup_ref_model model;
  int errors = 0;

  // a pattern of eight bits-per-symbol values, repeated over every user
  function automatic void fill_qm(input int pattern[8], output int qm[MaxUsers]);
    foreach (qm[u]) qm[u] = pattern[u%8];
  endfunction

  // The specification's piecewise-linear LLR in double precision. The max-log LLR is
  // 4 SINR t / c^2 and the byte counts it in units of 1/4, so the byte is 16 SINR t / c^2.
  function automatic real expected_llr(int bits, real point_re, real point_im, int q, real snr);
    int  per_axis = bits / 2;
    int  k = q / 2;
    real t = (q % 2 == 0) ? point_re : point_im;
    for (int i = 1; i <= k; i++) t = real'(1 << (per_axis - i)) - ((t < 0.0) ? -t : t);
    return 16.0 * snr * t / qam_energy(bits);
  endfunction

  // every point of each modulation: signs against the bit, values against the double form
  task automatic check_points(input int bits, input int unsigned sinr, input bit expect_clip);
    int qm[MaxUsers];
    int clipped = 0;
    real snr = real'(sinr) / 64.0;
    for (int u = 0; u < MaxUsers; u++) qm[u] = bits;
    for (int symbol = 0; symbol < (1 << bits); symbol++) begin
      shortint xr[MaxUsers], xi[MaxUsers], zr[MaxUsers], zi[MaxUsers];
      int unsigned inv_bias[MaxUsers], sinr_terms[MaxUsers];
      byte llr[MaxUsers][MaxBitsPerSymbol];
      int sat;
      int expected_sat = 0;
      real grid_re, grid_im, re, im;
      nr_point_grid(bits, symbol, grid_re, grid_im);
      nr_point(bits, symbol, re, im);
      for (int u = 0; u < MaxUsers; u++) begin
        xr[u] = to_s16(re * 8192.0);
        xi[u] = to_s16(im * 8192.0);
        inv_bias[u] = 4096;
        sinr_terms[u] = sinr;
      end
      model.llr_lane(1, qm, xr, xi, inv_bias, sinr_terms, llr, zr, zi, sat);
      if (zr[0] != xr[0] || zi[0] != xi[0]) begin
        $error("Q %0d symbol 0x%02x: unit inverse bias changed z", bits, symbol);
        errors++;
      end
      for (int q = 0; q < bits; q++) begin
        real expected = expected_llr(bits, grid_re, grid_im, q, snr);
        real rounded = $floor(expected + 0.5);
        bit  bit_value = symbol[q];
        if (rounded > 127.0) begin
          rounded = 127.0;
          expected_sat++;
        end
        if (rounded < -128.0) begin
          rounded = -128.0;
          expected_sat++;
        end
        if ((bit_value == 1'b0 && llr[0][q] <= 0) || (bit_value == 1'b1 && llr[0][q] >= 0)) begin
          $error("Q %0d symbol 0x%02x bit %0d = %0d: LLR %0d has the wrong sign", bits, symbol, q,
                 bit_value, llr[0][q]);
          errors++;
        end
        if (abs_real(real'(llr[0][q]) - rounded) > 1.0) begin
          $error("Q %0d symbol 0x%02x bit %0d: LLR %0d, expected %f", bits, symbol, q, llr[0][q],
                 expected);
          errors++;
        end
        for (int u = 1; u < MaxUsers; u++) begin
          if (llr[u][q] != llr[0][q]) begin
            $error("Q %0d symbol 0x%02x: user %0d differs from user 0", bits, symbol, u);
            errors++;
          end
        end
      end
      // only user 0 is active, and its clipped LLRs are all its saturations
      if (sat != expected_sat) begin
        $error("Q %0d symbol 0x%02x: %0d saturations, expected %0d", bits, symbol, sat,
               expected_sat);
        errors++;
      end
      clipped += expected_sat;
    end
    if (expect_clip && clipped == 0) begin
      $error("Q %0d sinr %0d: no LLR was clipped", bits, sinr);
      errors++;
    end
  endtask

  // bit order on a mixed lane: user u carries a one in bit u % Q only
  task automatic check_mixed_lane();
    int mixed[8] = '{2, 4, 6, 8, 8, 6, 4, 2};
    int qm[MaxUsers];
    shortint xr[MaxUsers], xi[MaxUsers], zr[MaxUsers], zi[MaxUsers];
    int unsigned inv_bias[MaxUsers], sinr_terms[MaxUsers];
    byte llr [MaxUsers][MaxBitsPerSymbol];
    int  sat;
    fill_qm(mixed, qm);
    for (int u = 0; u < MaxUsers; u++) begin
      real re, im;
      nr_point(qm[u], 1 << (u % qm[u]), re, im);
      xr[u] = to_s16(re * 8192.0);
      xi[u] = to_s16(im * 8192.0);
      inv_bias[u] = 4096;
      sinr_terms[u] = 32'(64 * int'(qam_energy(qm[u])) / 2);
    end
    model.llr_lane(MaxUsers, qm, xr, xi, inv_bias, sinr_terms, llr, zr, zi, sat);
    if (sat != 0) begin
      $error("mixed lane: %0d saturations", sat);
      errors++;
    end
    for (int u = 0; u < MaxUsers; u++) begin
      if (zr[u] != xr[u] || zi[u] != xi[u]) begin
        $error("mixed lane: user %0d z changed by a unit inverse bias", u);
        errors++;
      end
      for (int q = 0; q < MaxBitsPerSymbol; q++) begin
        bit one = (q == u % qm[u]);
        if (q >= qm[u]) begin
          if (llr[u][q] != 0) begin
            $error("mixed lane: user %0d byte %0d beyond Q is %0d", u, q, llr[u][q]);
            errors++;
          end
        end else if ((one && llr[u][q] >= 0) || (!one && llr[u][q] <= 0)) begin
          $error("mixed lane: user %0d bit %0d LLR %0d", u, q, llr[u][q]);
          errors++;
        end
      end
    end
  endtask

  // unbiasing: z = x * inv_bias, clipped at 16 bits
  task automatic check_unbias();
    int qm[MaxUsers];
    shortint xr[MaxUsers], xi[MaxUsers], zr[MaxUsers], zi[MaxUsers];
    int unsigned inv_bias[MaxUsers], sinr_terms[MaxUsers];
    byte llr [MaxUsers][MaxBitsPerSymbol];
    int  sat;
    // users 8 to 15 repeat users 0 to 7 with the sign turned
    for (int u = 0; u < MaxUsers; u++) begin
      int sign = (u < 8) ? 1 : -1;
      qm[u] = 2;
      xr[u] = shortint'(sign * 1000 * (u % 8 + 1));
      xi[u] = shortint'(-sign * 1000 * (u % 8 + 1));
      inv_bias[u] = 32'(4096 + 1024 * (u % 8));
      sinr_terms[u] = 0;
    end
    model.llr_lane(MaxUsers, qm, xr, xi, inv_bias, sinr_terms, llr, zr, zi, sat);
    if (sat != 0) begin
      $error("unbias: %0d saturations", sat);
      errors++;
    end
    for (int u = 0; u < MaxUsers; u++) begin
      real sign = (u < 8) ? 1.0 : -1.0;
      real expected = sign * $floor(
          real'(1000 * (u % 8 + 1)) * real'(4096 + 1024 * (u % 8)) / 4096.0 + 0.5
      );
      if (real'(zr[u]) != expected || real'(zi[u]) != -expected) begin
        $error("unbias user %0d: z (%0d, %0d), expected (%f, %f)", u, zr[u], zi[u], expected,
               -expected);
        errors++;
      end
      if (llr[u][0] != 0 || llr[u][1] != 0) begin
        $error("unbias user %0d: LLR nonzero with a zero SINR term", u);
        errors++;
      end
    end
  endtask

  task automatic run();
    seed_random();
    model = new(1'b0);

    // LLR tables from their formulas against the specification's list
    if (model.c_q[0] != 5793 || model.c_q[1] != 12953 || model.c_q[2] != 26545 ||
        model.c_q[3] != 53405 || model.k_q[0] != 32768 || model.k_q[1] != 6554 ||
        model.k_q[2] != 1560 || model.k_q[3] != 386) begin
      $error("modulation constants differ from the specification's table");
      errors++;
    end

    // SINR of c^2 / 4 scales the outermost LLR to 4 (2^m - 1), within range
    check_points(2, 32, 1'b0);
    check_points(4, 160, 1'b0);
    check_points(6, 672, 1'b0);
    check_points(8, 2720, 1'b0);
    // high SINR clips, up to the largest 22-bit SINR term
    check_points(2, 8192, 1'b1);
    check_points(4, 25600, 1'b1);
    check_points(6, 86016, 1'b1);
    check_points(8, 4194303, 1'b1);
    check_mixed_lane();
    check_unbias();

    finish_test(errors);
  endtask

  initial run();

endmodule
