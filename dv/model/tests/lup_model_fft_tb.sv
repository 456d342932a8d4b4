module lup_model_fft_tb;

  import lup_model_pkg::*;
  import lup_model_test_pkg::*;

  localparam int Trials = 300;

  lup_ref_model model;
  int errors = 0;

  // Per-output error bound in input LSBs, from the stage recursion
  //   E_s = (2 / 2^sigma_s) (1 + 2^-14) E_(s-1) + 2^-(0.5 + guard) + T_s,
  // where 2^-(0.5 + guard) is one rounding of both parts on the stage grid, which is finer
  // than the input's by the guard bits, and T_s the twiddle quantization, at most
  // 2 M_(s-1) 2^-14.5 / 2^sigma_s for a stage input bounded by M_(s-1). The output rounding
  // adds 2^-0.5.
  function automatic real error_bound(real input_peak);
    real bound = 0.0;
    real peak = input_peak;
    real stage_rounding = $sqrt(0.5) / real'(1 << FftGuardBits);
    for (int s = 1; s <= 6; s++) begin
      real gain = (s % 2 == 1) ? 1.0 : 2.0;
      real twiddle = 2.0 * peak * $pow(2.0, -14.5) * gain / 2.0;
      bound = gain * (1.0 + $pow(2.0, -14)) * bound + stage_rounding + twiddle;
      peak  = peak * gain;
    end
    return bound + $sqrt(0.5);
  endfunction

  task automatic check_against_dft(input shortint xr[64], input shortint xi[64], input string label,
                                   inout real worst);
    shortint yr[64], yi[64];
    int  sat;
    real peak = 0.0;
    real bound;
    foreach (xr[n])
      peak = (($sqrt(real'(xr[n]) ** 2 + real'(xi[n]) ** 2)) > peak) ?
          $sqrt(real'(xr[n]) ** 2 + real'(xi[n]) ** 2) : peak;
    bound = error_bound(peak);
    model.fft64(1'b1, xr, xi, yr, yi, sat);
    if (sat != 0) begin
      $error("%s: %0d saturations on an input that cannot saturate", label, sat);
      errors++;
    end
    for (int k = 0; k < 64; k++) begin
      int  beam = bitrev6(k);
      real acc_re = 0.0;
      real acc_im = 0.0;
      real err;
      for (int n = 0; n < 64; n++) begin
        real angle = -2.0 * Pi * real'(n * beam) / 64.0;
        acc_re += real'(xr[n]) * $cos(angle) - real'(xi[n]) * $sin(angle);
        acc_im += real'(xr[n]) * $sin(angle) + real'(xi[n]) * $cos(angle);
      end
      acc_re /= 8.0;
      acc_im /= 8.0;
      err = $sqrt((real'(yr[k]) - acc_re) ** 2 + (real'(yi[k]) - acc_im) ** 2);
      if (err > worst) worst = err;
      if (err > bound) begin
        $error("%s: cycle %0d beam %0d got (%0d, %0d), DFT (%f, %f), error %f > bound %f", label,
               k, beam, yr[k], yi[k], acc_re, acc_im, err, bound);
        errors++;
      end
    end
  endtask

  task automatic check_saturation(input int value_re, input int value_im, input int expected_sat,
                                  input int expected_re, input int expected_im);
    shortint xr[64], xi[64], yr[64], yi[64];
    int sat;
    foreach (xr[n]) begin
      xr[n] = shortint'(value_re);
      xi[n] = shortint'(value_im);
    end
    model.fft64(1'b1, xr, xi, yr, yi, sat);
    if (sat != expected_sat || yr[0] != shortint'(expected_re) ||
        yi[0] != shortint'(expected_im)) begin
      $error(
          "constant (%0d, %0d): y0 (%0d, %0d) with %0d saturations, expected (%0d, %0d) with %0d",
          value_re, value_im, yr[0], yi[0], sat, expected_re, expected_im, expected_sat);
      errors++;
    end
    for (int k = 1; k < 64; k++) begin
      if (yr[k] != 0 || yi[k] != 0) begin
        $error("constant (%0d, %0d): cycle %0d not zero", value_re, value_im, k);
        errors++;
      end
    end
  endtask

  task automatic run();
    real worst = 0.0;
    seed_random();
    model = new(1'b0);

    // random vectors at several levels
    for (int trial = 0; trial < Trials; trial++) begin
      shortint xr[64], xi[64];
      int level = 1 << random_range(6, 12);
      foreach (xr[n]) begin
        xr[n] = shortint'(random_range(-level, level));
        xi[n] = shortint'(random_range(-level, level));
      end
      check_against_dft(xr, xi, $sformatf("random trial %0d", trial), worst);
    end

    // single tones up to 8 x 3,900 at the output
    for (int beam = 0; beam < 64; beam++) begin
      shortint xr[64], xi[64];
      real phase = 2.0 * Pi * uniform();
      foreach (xr[n]) begin
        real angle = 2.0 * Pi * real'(beam * n) / 64.0 + phase;
        xr[n] = to_s16(3900.0 * $cos(angle));
        xi[n] = to_s16(3900.0 * $sin(angle));
      end
      check_against_dft(xr, xi, $sformatf("tone %0d", beam), worst);
    end
    $display("largest FFT error %f LSB", worst);

    // antenna mode passes samples through
    for (int trial = 0; trial < 20; trial++) begin
      shortint xr[64], xi[64], yr[64], yi[64];
      int sat;
      foreach (xr[n]) begin
        xr[n] = shortint'($urandom);
        xi[n] = shortint'($urandom);
      end
      model.fft64(1'b0, xr, xi, yr, yi, sat);
      if (yr != xr || yi != xi || sat != 0) begin
        $error("antenna mode is not the identity");
        errors++;
      end
    end

    // full-scale constants: stage 6 and the output each clip the DC term of every nonzero part
    check_saturation(32767, 0, 2, 32767, 0);
    check_saturation(32767, 32767, 4, 32767, 32767);
    check_saturation(-32768, -32768, 4, -32768, -32768);
    check_saturation(-32768, 32767, 4, -32768, 32767);
    check_saturation(4095, -4096, 0, 32760, -32768);

    finish_test(errors);
  endtask

  initial run();

endmodule
