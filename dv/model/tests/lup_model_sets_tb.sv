module lup_model_sets_tb;

  import lup_dv_pkg::lup_mem_image;
  import lup_dv_pkg::lup_job_desc;
  import lup_dv_pkg::DescBytes;
  import lup_dv_pkg::VectorBytes;
  import lup_model_pkg::*;
  import lup_model_test_pkg::*;

  localparam real EntryRms = 512.0;
  localparam int unsigned NoiseVar30dB = 262;
  localparam longint unsigned AddressLimit = 64'(1) << 48;

  lup_ref_model fr2_model;
  lup_ref_model fr1_model;
  int errors = 0;

  function automatic void fail(string text);
    $error("%s", text);
    errors++;
  endfunction

  function automatic void expect_value(string label, longint value, longint expected);
    if (value != expected) fail($sformatf("%s: %0d, expected %0d", label, value, expected));
  endfunction

  function automatic int starts_of(int first, int second = 0, int third = 0);
    int field = 0;
    if (first != 0) field |= 1 << first;
    if (second != 0) field |= 1 << second;
    if (third != 0) field |= 1 << third;
    return field;
  endfunction

  function automatic lup_job_desc job_desc(int users, int interferers, int symbols, int stride,
                                           int mode, int nsc, int set_starts);
    lup_job_desc d = shaped_desc(users, interferers, symbols, stride, mode, nsc, NoiseVar30dB);
    d.set_starts = set_starts;
    d.h_base = 64'h0000_0100_0000_0000;
    d.y_base = 64'h0000_0200_0000_0000;
    d.y_pitch = longint'(nsc) * VectorBytes + 384;
    for (int u = 0; u < MaxUsers; u++) begin
      d.qm[u] = (u < users) ? 2 + 2 * (u % 4) : 0;
      d.llr_base[u] = 64'h0000_0300_0000_0000 + longint'(u) * 64'h0100_0000;
    end
    return d;
  endfunction

  // field bytes, set geometry and addresses
  task automatic check_field();
    lup_job_desc d = job_desc(MaxUsers - 2, 2, 13, 5, 0, 3300, 'h1ffe);
    lup_job_desc copy = new();
    byte unsigned raw[DescBytes];
    int first[3] = '{0, 4, 7};
    int count[3] = '{4, 3, 1};
    int middle[3] = '{1, 5, 7};

    d.pack(raw);
    expect_value("byte 0x38", raw['h38], 'hfe);
    expect_value("byte 0x39", raw['h39], 'h1f);
    for (int i = (MaxUsers > 8) ? 'h3a : 'h34; i < 'h40; i++)
      if (i < 'h38 || i > 'h39) expect_value($sformatf("byte 0x%02x", i), raw[i], 0);
    copy.unpack(raw);
    expect_value("set starts read back", copy.set_starts, 'h1ffe);
    expect_value("sets of every start", d.sets(), 13);
    for (int s = 0; s < 13; s++) begin
      expect_value($sformatf("first symbol of set %0d", s), d.set_first_symbol(s), s);
      expect_value($sformatf("set of symbol %0d", s), d.symbol_set(s), s);
    end

    d.symbols = 8;
    d.set_starts = starts_of(4, 7, 9);
    expect_value("sets below S", d.sets(), 3);
    for (int set = 0; set < 3; set++) begin
      expect_value($sformatf("first symbol of set %0d", set), d.set_first_symbol(set), first[set]);
      expect_value($sformatf("symbols of set %0d", set), d.set_symbols(set), count[set]);
      expect_value($sformatf("middle symbol of set %0d", set), d.set_middle_symbol(set),
                   middle[set]);
    end
    expect_value("set of symbol 3", d.symbol_set(3), 0);
    expect_value("set of symbol 6", d.symbol_set(6), 1);
    expect_value("set of symbol 7", d.symbol_set(7), 2);
    d.symbols = 13;
    d.set_starts = starts_of(4, 9);
    expect_value("sets of starts 4 and 9", d.sets(), 3);
    for (int s = 0; s < 13; s++)
      expect_value($sformatf("starts 4 and 9, set of symbol %0d", s), d.symbol_set(s),
                   (s < 4) ? 0 : (s < 9) ? 1 : 2);

    d.symbols = 8;
    d.set_starts = 'he001;
    expect_value("sets of the reserved bits alone", d.sets(), 1);
    expect_value("symbols of the set", d.set_symbols(0), 8);

    // P = 4 x 206 + 1 at stride 5 with 3,300 subcarriers
    d.set_starts = starts_of(2, 5);
    expect_value("basepoints", d.basepoints(), 825);
    expect_value("address of set 0", longint'(d.h_addr(17, 3)), longint'(d.h_addr(17, 3, 0)));
    expect_value("address of set 2", longint'(d.h_addr(17, 3, 2)),
                 longint'(d.h_base + ((2 * 825 + 17) * MaxUsers + 3) * 256));
    expect_value("matrix region", longint'(d.h_bytes()), 3 * 825 * MaxUsers * 256);
  endtask

  task automatic expect_code(lup_ref_model model, lup_job_desc d, string label, int expected,
                             int poke = -1);
    localparam longint unsigned DescAddr = 64'h0000_0400_0000_0100;
    lup_mem_image mem = new();
    int code;
    d.write_to(mem, DescAddr);
    if (poke >= 0) mem.write8(DescAddr + longint'(poke), 8'h01);
    code = model.desc_error(mem, DescAddr);
    if (code != expected)
      fail($sformatf("descriptor %s: code 0x%02x, expected 0x%02x", label, code, expected));
  endtask

  // the reserved bits, starts at or above S and the matrix region of every set
  task automatic check_codes();
    lup_job_desc d;
    longint unsigned one_set;

    d = job_desc(MaxUsers - 2, 2, 13, 5, 0, 3300, 'h1ffe);
    expect_code(fr2_model, d, "every start below S", 0);
    expect_code(fr1_model, d, "every start below S, FR1 build", 0);
    for (int b = 0; b < 16; b++) begin
      if (b >= 1 && b <= 12) continue;
      d = job_desc(MaxUsers - 2, 2, 13, 5, 0, 3300, 1 << b);
      expect_code(fr2_model, d, $sformatf("set start bit %0d", b), CheckReserved);
    end
    d = job_desc(MaxUsers - 2, 2, 13, 5, 0, 3300, 'he000);
    expect_code(fr2_model, d, "bits 13 to 15", CheckReserved);
    d = job_desc(MaxUsers - 2, 2, 13, 15, 0, 3300, 0);
    expect_code(fr2_model, d, "prior_base byte 0x3a beside a zero field", CheckPriorBase, 'h3a);
    d.set_starts = starts_of(6);
    expect_code(fr2_model, d, "prior_base byte 0x3f beside a start", CheckPriorBase, 'h3f);
    d.set_starts = 'h8000;
    expect_code(fr2_model, d, "reserved bit 15 before prior_base byte 0x3a", CheckReserved, 'h3a);

    d = job_desc(MaxUsers, 0, 4, 5, 0, 3300, starts_of(4));
    expect_code(fr2_model, d, "start at S", CheckSetStarts);
    d.set_starts = starts_of(1, 12);
    expect_code(fr2_model, d, "starts at 1 and 12 with S = 4", CheckSetStarts);
    d.symbols = 12;
    expect_code(fr2_model, d, "start at 12 with S = 12", CheckSetStarts);
    d.symbols = 13;
    expect_code(fr2_model, d, "start at 12 with S = 13", 0);
    d.symbols = 4;
    d.set_starts = starts_of(4) | 1;
    expect_code(fr2_model, d, "start at S and bit 0", CheckReserved);
    d.set_starts = starts_of(4) | 'h8000;
    expect_code(fr2_model, d, "start at S and bit 15", CheckReserved);
    d.set_starts  = starts_of(4);
    d.llr_base[2] = d.llr_base[1] + d.llr_bytes(1) - 1;
    expect_code(fr2_model, d, "start at S and an LLR overlap", CheckLlrOverlap);
    d = job_desc(MaxUsers, 0, 0, 5, 0, 3300, starts_of(4));
    expect_code(fr2_model, d, "start with S = 0", CheckSymbols);

    // an h_base whose region holds one set but not two
    d = job_desc(MaxUsers, 0, 4, 5, 0, 3300, starts_of(4));
    one_set = longint'(d.basepoints()) * longint'(d.columns()) * VectorBytes;
    d.h_base = AddressLimit - one_set;
    expect_code(fr2_model, d, "start at S, region of one set", CheckSetStarts);
    d.set_starts = 'he000;
    expect_code(fr2_model, d, "bits 13 to 15, region of one set", CheckReserved);
    d.set_starts = 0;
    expect_code(fr2_model, d, "no start, region of one set", 0);
    d.set_starts = starts_of(3);
    expect_code(fr2_model, d, "start at 3, region of one set", CheckHBase);
    d.set_starts = starts_of(4);
    d.h_base += 128;
    expect_code(fr2_model, d, "start at S, region of one set past 2^48", CheckHBase);

    // the region of 13 sets up to 2^48 and one line past it
    d = job_desc(MaxUsers - 2, 2, 13, 15, 0, 3300, 'h1ffe);
    d.h_base = AddressLimit - 13 * longint'(d.basepoints()) * longint'(d.columns()) * VectorBytes;
    expect_code(fr2_model, d, "13 sets up to 2^48", 0);
    d.h_base += 128;
    expect_code(fr2_model, d, "13 sets past 2^48", CheckHBase);
    d.set_starts = 'h0ffe;
    expect_code(fr2_model, d, "12 sets from the same base", 0);
  endtask

  // inputs at the nominal level, every set drawn alone
  function automatic void write_inputs(lup_mem_image mem, lup_job_desc d, real gain);
    real scale = EntryRms * gain / $sqrt(2.0);
    for (int set = 0; set < d.sets(); set++) begin
      for (int p = 0; p < d.basepoints(); p++) begin
        for (int c = 0; c < d.columns(); c++) begin
          for (int b = 0; b < Antennas; b++)
          mem.write_cplx(d.h_addr(p, c, set) + longint'(4 * b), to_s16(gauss() * scale), to_s16(
                         gauss() * scale));
        end
      end
    end
    for (int s = 0; s < d.symbols; s++) begin
      for (int k = 0; k < d.nsc; k++) begin
        for (int b = 0; b < Antennas; b++)
        mem.write_cplx(d.y_addr(s, k) + longint'(4 * b), to_s16(gauss() * 3.0 * EntryRms), to_s16(
                       gauss() * 3.0 * EntryRms));
      end
    end
  endfunction

  // the estimates of set 0 in every set, column 1 a copy of column 0
  function automatic void copy_first_set(lup_mem_image mem, lup_job_desc d);
    for (int set = 0; set < d.sets(); set++) begin
      for (int p = 0; p < d.basepoints(); p++) begin
        for (int c = 0; c < d.columns(); c++) begin
          for (int b = 0; b < Antennas; b++) begin
            shortint re, im;
            mem.read_cplx(d.h_addr(p, (c == 1) ? 0 : c, 0) + longint'(4 * b), re, im);
            mem.write_cplx(d.h_addr(p, c, set) + longint'(4 * b), re, im);
          end
        end
      end
    end
  endfunction

  // the symbols `first` on of a D-set job against a one-set job of those symbols
  function automatic void compare_symbols(string label, lup_job_desc d, lup_ref_result whole,
                                          lup_ref_result part, int first, int symbols);
    for (int u = 0; u < d.users; u++) begin
      int q = d.qm[u];
      for (int n = 0; n < symbols * d.nsc; n++) begin
        int m = first * d.nsc + n;
        if (whole.z_re[u][m] != part.z_re[u][n] || whole.z_im[u][m] != part.z_im[u][n])
          fail($sformatf(
               "%s: user %0d symbol %0d subcarrier %0d estimate differs",
               label,
               u,
               m / d.nsc,
               m % d.nsc
               ));
        for (int i = 0; i < q; i++) begin
          if (whole.llr[u][m*q+i] != part.llr[u][n*q+i]) begin
            fail($sformatf(
                 "%s: user %0d symbol %0d subcarrier %0d bit %0d LLR %0d, %0d alone",
                 label,
                 u,
                 m / d.nsc,
                 m % d.nsc,
                 i,
                 whole.llr[u][m*q+i],
                 part.llr[u][n*q+i]
                 ));
            return;
          end
        end
      end
    end
  endfunction

  // A job with channel sets gives, set by set, the LLRs and counts of one-set jobs that take
  // that set's estimates and symbols.
  task automatic check_segments(lup_ref_model model, string label, int users, int interferers,
                                int symbols, int stride, int mode, int nsc, int set_starts,
                                int unsigned thr, real gain);
    lup_mem_image mem = new();
    lup_job_desc d = job_desc(users, interferers, symbols, stride, mode, nsc, set_starts);
    lup_ref_result whole;
    longint sums[7] = '{default: 0};
    longint counts[7];
    string names[7] = '{
        "FFT saturations",
        "BPU saturations",
        "EQ saturations",
        "LLR saturations",
        "floors",
        "gated",
        "matrices"
    };
    d.thr_data   = thr;
    d.thr_matrix = thr;
    expect_code(model, d, {label, " descriptor"}, 0);
    write_inputs(mem, d, gain);
    whole = model.run_job(d, mem);
    for (int set = 0; set < d.sets(); set++) begin
      lup_job_desc   part = job_desc(users, interferers, d.set_symbols(set), stride, mode, nsc, 0);
      lup_ref_result alone;
      part.thr_data = thr;
      part.thr_matrix = thr;
      part.h_base = d.h_addr(0, 0, set);
      part.y_base = d.y_addr(d.set_first_symbol(set), 0);
      part.y_pitch = d.y_pitch;
      alone = model.run_job(part, mem);
      compare_symbols($sformatf("%s set %0d", label, set), d, whole, alone, d.set_first_symbol(set),
                      d.set_symbols(set));
      sums[0] += alone.fft_saturations;
      sums[1] += alone.bpu_saturations;
      sums[2] += alone.eq_saturations;
      sums[3] += alone.llr_saturations;
      sums[4] += alone.floors;
      sums[5] += alone.gated;
      sums[6] += alone.matrices;
    end
    counts = '{
        whole.fft_saturations,
        whole.bpu_saturations,
        whole.eq_saturations,
        whole.llr_saturations,
        whole.floors,
        whole.gated,
        whole.matrices
    };
    foreach (counts[i]) expect_value($sformatf("%s %s", label, names[i]), counts[i], sums[i]);
    expect_value($sformatf("%s matrices", label), whole.matrices, d.sets() * d.basepoints());
    $display(
        "%s: %0d sets, %0d matrices, %0d saturations (FFT %0d, BPU %0d, EQ %0d, LLR %0d), %0d floors, %0d gated",
        label, d.sets(), whole.matrices, whole.saturations, whole.fft_saturations,
        whole.bpu_saturations, whole.eq_saturations, whole.llr_saturations, whole.floors,
        whole.gated);
  endtask

  // Every set a copy of the same estimates: the LLRs and lane counts of the one-set job, and
  // its matrix counts once for every set.
  task automatic check_copies(lup_ref_model model, string label, int users, int symbols, int stride,
                              int nsc, int set_starts, real gain);
    lup_mem_image mem = new();
    lup_job_desc  d = job_desc(users, 0, symbols, stride, 0, nsc, set_starts);
    lup_job_desc  plain = job_desc(users, 0, symbols, stride, 0, nsc, 0);
    lup_ref_result sets_result, plain_result;
    d.noise_var = 0;
    plain.noise_var = 0;
    expect_code(model, d, {label, " descriptor"}, 0);
    write_inputs(mem, d, gain);
    copy_first_set(mem, d);
    sets_result  = model.run_job(d, mem);
    plain_result = model.run_job(plain, mem);
    compare_symbols(label, d, sets_result, plain_result, 0, symbols);
    expect_value({label, " EQ saturations"}, sets_result.eq_saturations,
                 plain_result.eq_saturations);
    expect_value({label, " LLR saturations"}, sets_result.llr_saturations,
                 plain_result.llr_saturations);
    expect_value({label, " gated"}, sets_result.gated, plain_result.gated);
    expect_value({label, " floors"}, sets_result.floors, d.sets() * plain_result.floors);
    expect_value({label, " BPU saturations"}, sets_result.bpu_saturations,
                 d.sets() * plain_result.bpu_saturations);
    expect_value({label, " matrices"}, sets_result.matrices, d.sets() * plain_result.matrices);
    if (plain_result.floors == 0 || plain_result.bpu_saturations == 0)
      fail($sformatf(
           "%s: %0d floors and %0d BPU saturations, both needed",
           label,
           plain_result.floors,
           plain_result.bpu_saturations
           ));
    $display("%s: %0d sets, one set gives %0d floors and %0d BPU saturations", label, d.sets(),
             plain_result.floors, plain_result.bpu_saturations);
  endtask

  // At stride 15 pair 1 takes the left basepoint from unit 1 and the right one from unit 2, and
  // stride 5 has no pairs. Units 0 and 3 of the pair-1 inputs hold other values, so a read of
  // them shows.
  task automatic check_pairs();
    shortint bwr[BasepointUnits][Antennas][MaxUsers], bwi[BasepointUnits][Antennas][MaxUsers];
    shortint pwr[BasepointUnits][Antennas][MaxUsers], pwi[BasepointUnits][Antennas][MaxUsers];
    int unsigned binv[BasepointUnits][MaxUsers], bsinr[BasepointUnits][MaxUsers];
    int unsigned pinv[BasepointUnits][MaxUsers], psinr[BasepointUnits][MaxUsers];
    int strides[2] = '{15, 5};
    int lanes[2] = '{16, 12};
    // units 1 and 2 hold units 0 and 3, units 0 and 3 hold each other
    int source[BasepointUnits] = '{3, 0, 3, 0};
    foreach (bwr[k, b, u]) begin
      bwr[k][b][u] = shortint'($urandom);
      bwi[k][b][u] = shortint'($urandom);
    end
    foreach (binv[k, u]) begin
      binv[k][u]  = $urandom % 65536;
      bsinr[k][u] = $urandom % (1 << 22);
    end
    foreach (source[k]) begin
      pwr[k]   = bwr[source[k]];
      pwi[k]   = bwi[source[k]];
      pinv[k]  = binv[source[k]];
      psinr[k] = bsinr[source[k]];
    end
    foreach (strides[i]) begin
      foreach (lanes[j]) begin
        for (int lane = 0; lane < lanes[j]; lane++) begin
          shortint wr[Antennas][MaxUsers], wi[Antennas][MaxUsers];
          shortint pair_wr[Antennas][MaxUsers], pair_wi[Antennas][MaxUsers];
          int unsigned inv_bias[MaxUsers], sinr[MaxUsers], pair_inv[MaxUsers], pair_sinr[MaxUsers];
          fr2_model.interp(strides[i], lanes[j], lane, bwr, bwi, binv, bsinr, wr, wi, inv_bias,
                           sinr);
          if (strides[i] == 15)
            fr2_model.interp(15, lanes[j], lane, pwr, pwi, pinv, psinr, pair_wr, pair_wi, pair_inv,
                             pair_sinr, 1);
          else
            fr2_model.interp(5, lanes[j], lane, bwr, bwi, binv, bsinr, pair_wr, pair_wi, pair_inv,
                             pair_sinr, 1);
          if (pair_wr != wr || pair_wi != wi || pair_inv != inv_bias || pair_sinr != sinr)
            fail($sformatf(
                 "stride %0d, %0d lanes, lane %0d: pair 1 differs", strides[i], lanes[j], lane));
        end
      end
    end
  endtask

  task automatic run();
    seed_random();
    fr2_model = new(1'b0);
    fr1_model = new(1'b1);

    check_field();
    check_codes();
    check_pairs();

    check_segments(fr2_model, "antenna stride 5 partial group", MaxUsers, 0, 7, 5, 0, 36, starts_of(
                   2, 6), 0, 1.0);
    check_segments(fr2_model, "beamspace stride 15 gating", MaxUsers - 3, 3, 5, 15, 1, 36,
                   starts_of(1, 2, 4), 300, 1.0);
    check_segments(fr1_model, "FR1 stride 15 strong estimates", MaxUsers / 2, 1, 13, 15, 0, 24,
                   'h1ffe, 0, 6.0);
    check_segments(fr2_model, "one symbol", 2, 0, 1, 5, 1, 12, 0, 0, 1.0);
    check_copies(fr2_model, "copies stride 5", MaxUsers, 5, 5, 24, starts_of(1, 3), 6.0);
    check_copies(fr1_model, "copies stride 15", MaxUsers / 2, 13, 15, 36, 'h1ffe, 6.0);

    finish_test(errors);
  endtask

  initial run();

endmodule
