module lup_model_job_tb;

  import lup_dv_pkg::lup_mem_image;
  import lup_dv_pkg::lup_job_desc;
  import lup_dv_pkg::DescBytes;
  import lup_dv_pkg::VectorBytes;
  import lup_model_pkg::*;
  import lup_model_test_pkg::*;

  // Channel of user u at antenna b and subcarrier k: a flat term plus a weaker term rotating
  // once in ChannelPeriod subcarriers, at a per-entry RMS of 2^-6 of full scale.
  localparam real ChannelPeriod = 1500.0;
  localparam real Tilt = 0.3;
  localparam real EntryRms = 512.0;
  localparam int unsigned NoiseVar30dB = 262;

  lup_ref_model fr2_model;
  lup_ref_model fr1_model;
  int errors = 0;

  // channel terms of every column, drawn in the same order for every job
  real flat_re[Antennas][MaxUsers], flat_im[Antennas][MaxUsers];
  real tilt_re[Antennas][MaxUsers], tilt_im[Antennas][MaxUsers], phase[Antennas][MaxUsers];

  function automatic void draw_channel();
    real scale = EntryRms / $sqrt(2.0 * (1.0 + Tilt * Tilt));
    foreach (flat_re[b, c]) begin
      flat_re[b][c] = gauss() * scale;
      flat_im[b][c] = gauss() * scale;
      tilt_re[b][c] = gauss() * scale * Tilt;
      tilt_im[b][c] = gauss() * scale * Tilt;
      phase[b][c]   = 2.0 * Pi * uniform();
    end
  endfunction

  function automatic void channel(input int k, input int b, input int c, output real hr,
                                  output real hi);
    real angle = 2.0 * Pi * real'(k) / ChannelPeriod + phase[b][c];
    hr = flat_re[b][c] + tilt_re[b][c] * $cos(angle) - tilt_im[b][c] * $sin(angle);
    hi = flat_im[b][c] + tilt_re[b][c] * $sin(angle) + tilt_im[b][c] * $cos(angle);
  endfunction

  function automatic lup_job_desc job_desc(
      input int users, input int interferers, input int qm[MaxUsers], input int stride,
      input int mode, input int nsc, input int symbols, input int unsigned thr);
    lup_job_desc d = shaped_desc(users, interferers, symbols, stride, mode, nsc, NoiseVar30dB);
    d.thr_data = thr;
    d.thr_matrix = thr;
    d.h_base = 64'h0001_0000;
    d.y_base = 64'h0100_0000;
    d.y_pitch = longint'(nsc) * 256 + 128;
    for (int u = 0; u < MaxUsers; u++) begin
      d.qm[u] = (u < users) ? qm[u] : 0;
      d.llr_base[u] = 64'h0800_0000 + longint'(u) * 64'h1_0003;
    end
    return d;
  endfunction

  // channel estimates of every column at the basepoints, in frequency order
  function automatic void write_estimates(input lup_mem_image mem, input lup_job_desc d);
    int basepoint = 0;
    for (int g = 0; g * 16 < d.nsc; g++) begin
      int valid_lanes = (d.nsc - 16 * g < 16) ? d.nsc - 16 * g : 16;
      for (int lane = 0; lane < valid_lanes; lane += d.stride) begin
        int k = 16 * g + lane;
        for (int c = 0; c < d.columns(); c++) begin
          for (int b = 0; b < 64; b++) begin
            real hr, hi;
            channel(k, b, c, hr, hi);
            mem.write_cplx(d.h_addr(basepoint, c) + longint'(4 * b), to_s16(hr), to_s16(hi));
          end
        end
        basepoint++;
      end
    end
  endfunction

  // the noiseless received vector of symbol s, subcarrier k, from the first `columns` sources
  function automatic void write_received(input lup_mem_image mem, input lup_job_desc d, input int s,
                                         input int k, input int columns, input real xr[MaxUsers],
                                         input real xi[MaxUsers]);
    for (int b = 0; b < 64; b++) begin
      real yr = 0.0;
      real yi = 0.0;
      for (int c = 0; c < columns; c++) begin
        real hr, hi;
        channel(k, b, c, hr, hi);
        yr += hr * xr[c] - hi * xi[c];
        yi += hr * xi[c] + hi * xr[c];
      end
      mem.write_cplx(d.y_addr(s, k) + longint'(4 * b), to_s16(yr), to_s16(yi));
    end
  endfunction

  // a decoded bit whose LLR has the wrong sign or is zero
  function automatic void check_bit(input string label, input int u, input int i, input int nsc,
                                    input int q, input bit sent_bit, input byte value,
                                    inout int bit_errors);
    if (value == 0 || (value > 0) == sent_bit) begin
      if (bit_errors < 10)
        $error(
            "%s: user %0d symbol %0d subcarrier %0d bit %0d sent %0d, LLR %0d",
            label,
            u,
            i / nsc,
            i % nsc,
            q,
            sent_bit,
            value
        );
      bit_errors++;
    end
  endfunction

  // a noiseless job must decode every bit without a floored pivot
  function automatic void check_clean(input string label, input lup_ref_result res,
                                      input int bit_errors);
    if (bit_errors != 0) begin
      $error("%s: %0d bit errors", label, bit_errors);
      errors++;
    end
    if (res.floors != 0) begin
      $error("%s: %0d floored pivots", label, res.floors);
      errors++;
    end
  endfunction

  function automatic void show_counts(input lup_ref_result res);
    $display("  saturations %0d (FFT %0d, BPU %0d, EQ %0d, LLR %0d), %0d floors, %0d gated",
             res.saturations, res.fft_saturations, res.bpu_saturations, res.eq_saturations,
             res.llr_saturations, res.floors, res.gated);
  endfunction

  task automatic run_plant(input lup_ref_model model, input string label, input int users,
                           input int qm[MaxUsers], input int stride, input int mode, input int nsc,
                           input int symbols, input int unsigned thr, input bit expect_gating);
    lup_mem_image mem = new();
    lup_job_desc d = job_desc(users, 0, qm, stride, mode, nsc, symbols, thr);
    lup_ref_result res;
    int sent[MaxUsers][$];
    real sent_re[MaxUsers][$], sent_im[MaxUsers][$];
    int  bit_errors = 0;
    real worst_z = 0.0;

    draw_channel();

    write_estimates(mem, d);

    // noiseless received vectors
    for (int s = 0; s < symbols; s++) begin
      for (int k = 0; k < nsc; k++) begin
        real xr[MaxUsers], xi[MaxUsers];
        for (int u = 0; u < users; u++) begin
          int symbol_bits = int'($urandom % (32'(1) << qm[u]));
          nr_point(qm[u], symbol_bits, xr[u], xi[u]);
          sent[u].push_back(symbol_bits);
          sent_re[u].push_back(xr[u]);
          sent_im[u].push_back(xi[u]);
        end
        write_received(mem, d, s, k, users, xr, xi);
      end
    end

    res = model.run_job(d, mem);

    for (int u = 0; u < MaxUsers; u++) begin
      int expected_size = (u < users) ? symbols * nsc * qm[u] : 0;
      if (res.llr[u].size() != expected_size ||
          res.z_re[u].size() != ((u < users) ? symbols * nsc : 0)) begin
        $error("%s: user %0d has %0d LLRs, expected %0d", label, u, res.llr[u].size(),
               expected_size);
        errors++;
        continue;
      end
      for (int i = 0; i < ((u < users) ? symbols * nsc : 0); i++) begin
        real half_distance = 1.0 / $sqrt(qam_energy(qm[u]));
        real dz = $sqrt(
            (res.z_re[u][i] - sent_re[u][i]) ** 2 + (res.z_im[u][i] - sent_im[u][i]) ** 2
        );
        if (dz / half_distance > worst_z) worst_z = dz / half_distance;
        for (int q = 0; q < qm[u]; q++) begin
          byte value = res.llr[u][i*qm[u]+q];
          bit  sent_bit = sent[u][i][q];
          check_bit(label, u, i, nsc, q, sent_bit, value, bit_errors);
        end
      end
    end

    check_clean(label, res, bit_errors);
    if (expect_gating && res.gated == 0) begin
      $error("%s: no gated MAC with thresholds %0d", label, thr);
      errors++;
    end
    if (!expect_gating && res.gated != 0) begin
      $error("%s: %0d gated MACs where none may be", label, res.gated);
      errors++;
    end
    $display("%s: %0d bit errors, largest |z - x| %.3f of the half distance", label, bit_errors,
             worst_z);
    show_counts(res);
  endtask

  // Users and interferers with channels of the same kind and level in noiseless received
  // vectors. The job with the interferers' estimates as interference vectors must decode every
  // bit, and its error must lie well below that of the same job without them, which treats the
  // interference as noise.
  task automatic run_irc_plant(input lup_ref_model model, input string label, input int users,
                               input int interferers, input int qm[MaxUsers], input int stride,
                               input int mode, input int nsc, input int symbols);
    localparam longint unsigned PlainHBase = 64'h0040_0000;
    lup_mem_image mem = new();
    lup_job_desc d = job_desc(users, interferers, qm, stride, mode, nsc, symbols, 0);
    lup_job_desc plain = new();
    byte unsigned raw[DescBytes];
    lup_ref_result res;
    lup_ref_result plain_res;
    int columns = users + interferers;
    int sent[MaxUsers][$];
    real sent_re[MaxUsers][$], sent_im[MaxUsers][$];
    int  bit_errors = 0;
    int  plain_bit_errors = 0;
    real error_energy = 0.0;
    real plain_error_energy = 0.0;
    real irc_db, plain_db;

    draw_channel();

    // estimates of every column with interference vectors, and of the users alone
    d.pack(raw);
    plain.unpack(raw);
    plain.interferers = 0;
    plain.h_base = PlainHBase;
    write_estimates(mem, d);
    write_estimates(mem, plain);

    for (int s = 0; s < symbols; s++) begin
      for (int k = 0; k < nsc; k++) begin
        real xr[MaxUsers], xi[MaxUsers];
        for (int c = 0; c < columns; c++) begin
          int bits = (c < users) ? qm[c] : 8;
          int symbol_bits = int'($urandom % (32'(1) << bits));
          nr_point(bits, symbol_bits, xr[c], xi[c]);
          if (c < users) begin
            sent[c].push_back(symbol_bits);
            sent_re[c].push_back(xr[c]);
            sent_im[c].push_back(xi[c]);
          end
        end
        write_received(mem, d, s, k, columns, xr, xi);
      end
    end

    res = model.run_job(d, mem);
    plain_res = model.run_job(plain, mem);

    for (int u = 0; u < users; u++) begin
      if (res.llr[u].size() != symbols * nsc * qm[u] ||
          plain_res.llr[u].size() != symbols * nsc * qm[u]) begin
        $error("%s: user %0d has %0d and %0d LLRs, expected %0d", label, u, res.llr[u].size(),
               plain_res.llr[u].size(), symbols * nsc * qm[u]);
        errors++;
        continue;
      end
      for (int i = 0; i < symbols * nsc; i++) begin
        error_energy += (res.z_re[u][i] - sent_re[u][i]) ** 2 +
            (res.z_im[u][i] - sent_im[u][i]) ** 2;
        plain_error_energy += (plain_res.z_re[u][i] - sent_re[u][i]) ** 2 +
            (plain_res.z_im[u][i] - sent_im[u][i]) ** 2;
        for (int q = 0; q < qm[u]; q++) begin
          byte value = res.llr[u][i*qm[u]+q];
          byte plain_value = plain_res.llr[u][i*qm[u]+q];
          bit  sent_bit = sent[u][i][q];
          check_bit(label, u, i, nsc, q, sent_bit, value, bit_errors);
          if (plain_value == 0 || (plain_value > 0) == sent_bit) plain_bit_errors++;
        end
      end
    end
    irc_db   = 10.0 * $log10(error_energy / real'(users * symbols * nsc));
    plain_db = 10.0 * $log10(plain_error_energy / real'(users * symbols * nsc));

    check_clean(label, res, bit_errors);
    // interferers at a user's power leave an error near -15 dB without IRC
    if (irc_db > plain_db - 10.0) begin
      $error("%s: error %.1f dB with the interference vectors, %.1f dB without", label, irc_db,
             plain_db);
      errors++;
    end
    $display("%s: %0d bit errors, error %.1f dB; without the vectors %0d bit errors, %.1f dB",
             label, bit_errors, irc_db, plain_bit_errors, plain_db);
    show_counts(res);
  endtask

  // weights against the specification's table, then random basepoint values
  task automatic check_interpolation();
    int weights5[6] = '{0, 205, 410, 614, 819, 1024};
    int weights15[16] = '{
        0,
        68,
        137,
        205,
        273,
        341,
        410,
        478,
        546,
        614,
        683,
        751,
        819,
        887,
        956,
        1024
    };
    shortint bwr[BasepointUnits][Antennas][MaxUsers], bwi[BasepointUnits][Antennas][MaxUsers];
    shortint wr[Antennas][MaxUsers], wi[Antennas][MaxUsers];
    int unsigned binv[BasepointUnits][MaxUsers], bsinr[BasepointUnits][MaxUsers];
    int unsigned inv_bias[MaxUsers], sinr[MaxUsers];
    int strides[2] = '{5, 15};
    foreach (weights5[n]) begin
      if (fr2_model.interp_weight(n, 5) != weights5[n]) begin
        $error("stride 5 weight %0d is %0d", n, fr2_model.interp_weight(n, 5));
        errors++;
      end
    end
    foreach (weights15[n]) begin
      if (fr2_model.interp_weight(n, 15) != weights15[n]) begin
        $error("stride 15 weight %0d is %0d", n, fr2_model.interp_weight(n, 15));
        errors++;
      end
    end

    foreach (bwr[k, b, u]) begin
      bwr[k][b][u] = shortint'($urandom);
      bwi[k][b][u] = shortint'($urandom);
    end
    foreach (binv[k, u]) begin
      binv[k][u]  = $urandom % 65536;
      bsinr[k][u] = $urandom % (32'(1) << SinrBits);
    end
    foreach (strides[i]) begin
      for (int valid_lanes = 4; valid_lanes <= 16; valid_lanes += 4) begin
        for (int lane = 0; lane < valid_lanes; lane++) begin
          // basepoints below the valid lanes, and the pair around the lane
          int stride = strides[i];
          int last = ((valid_lanes - 1) / stride) * stride;
          int lane_a = (lane / stride) * stride;
          int lane_b = lane_a + stride;
          bit hold = (lane_a == last);
          logic [1:0] unit_a = 2'(lane_a / 5);
          logic [1:0] unit_b = hold ? unit_a : 2'(lane_b / 5);
          real weight = real'(lane - lane_a) / real'(stride);
          fr2_model.interp(stride, valid_lanes, lane, bwr, bwi, binv, bsinr, wr, wi, inv_bias,
                           sinr);
          for (int u = 0; u < MaxUsers; u++) begin
            real low = real'(binv[unit_a][u]);
            real expected = hold ? low : low + weight * (real'(binv[unit_b][u]) - low);
            real slack = hold ? 0.0 : abs_real(real'(binv[unit_b][u]) - low) / 2048.0 + 0.5;
            if (abs_real(real'(inv_bias[u]) - expected) > slack) begin
              $error("stride %0d lanes %0d lane %0d: inv_bias %0d, expected %f", stride,
                     valid_lanes, lane, inv_bias[u], expected);
              errors++;
            end
            low = real'(bsinr[unit_a][u]);
            expected = hold ? low : low + weight * (real'(bsinr[unit_b][u]) - low);
            slack = hold ? 0.0 : abs_real(real'(bsinr[unit_b][u]) - low) / 2048.0 + 0.5;
            if (abs_real(real'(sinr[u]) - expected) > slack) begin
              $error("stride %0d lanes %0d lane %0d: sinr %0d, expected %f", stride, valid_lanes,
                     lane, sinr[u], expected);
              errors++;
            end
            for (int b = 0; b < Antennas; b++) begin
              low = real'(bwr[unit_a][b][u]);
              expected = hold ? low : low + weight * (real'(bwr[unit_b][b][u]) - low);
              slack = hold ? 0.0 : abs_real(real'(bwr[unit_b][b][u]) - low) / 2048.0 + 0.5;
              if (abs_real(real'(wr[b][u]) - expected) > slack) begin
                $error("stride %0d lanes %0d lane %0d: W[%0d][%0d] %0d, expected %f", stride,
                       valid_lanes, lane, b, u, wr[b][u], expected);
                errors++;
              end
              low = real'(bwi[unit_a][b][u]);
              expected = hold ? low : low + weight * (real'(bwi[unit_b][b][u]) - low);
              slack = hold ? 0.0 : abs_real(real'(bwi[unit_b][b][u]) - low) / 2048.0 + 0.5;
              if (abs_real(real'(wi[b][u]) - expected) > slack) begin
                $error("stride %0d lanes %0d lane %0d: W[%0d][%0d] imaginary %0d, expected %f",
                       stride, valid_lanes, lane, b, u, wi[b][u], expected);
                errors++;
              end
            end
          end
        end
      end
    end
  endtask

  // descriptor bytes of the layout, and the round trip
  task automatic check_descriptor();
    lup_job_desc d = shaped_desc(MaxUsers, 5, 13, 15, 0, 3300, 32'hdead_beef);
    lup_job_desc copy = new();
    byte unsigned raw[DescBytes];
    d.h_base = 64'h0000_1234_5678_9a80;
    d.cookie = 64'h0123_4567_89ab_cdef;
    for (int u = 0; u < MaxUsers; u++) begin
      d.qm[u] = 2 + 2 * (u % 4);
      d.llr_base[u] = 64'h0000_7000_0000_0000 + longint'(u) * 64'h0101;
    end
    d.pack(raw);
    if (raw['h00] != 8'(MaxUsers) || raw['h02] != 15 || raw['h04] != 8'he4 || raw['h05] != 8'h0c ||
        raw['h06] != 5 || raw['h07] != 0 ||
        raw['h08] != 8'hef || raw['h0b] != 8'hde || raw['h10] != 8'h80 || raw['h15] != 8'h12 ||
        raw['h28] != 8'hef || raw['h2f] != 8'h01) begin
      $error("descriptor header bytes differ from the layout");
      errors++;
    end
    for (int i = 0; i < 8; i++) begin
      byte unsigned expected = (2 * i + 1 < int'(MaxUsers)) ? 8'h42 + 8'h44 * 8'(i % 2) : 8'h00;
      if (i < 4 || MaxUsers > 8) begin
        if (raw['h30+i] != expected) begin
          $error("descriptor byte 0x%02x is 0x%02x, expected 0x%02x", 'h30 + i, raw['h30+i],
                 expected);
          errors++;
        end
      end else if (raw['h30+i] != 0) begin
        $error("descriptor reserved byte 0x%02x is 0x%02x", 'h30 + i, raw['h30+i]);
        errors++;
      end
    end
    for (int u = 0; u < MaxUsers; u++) begin
      if (raw['h40+8*u] != 8'(u) || raw['h41+8*u] != 8'(u) || raw['h45+8*u] != 8'h70) begin
        $error("descriptor llr_base of user %0d at the wrong bytes", u);
        errors++;
      end
    end
    for (int i = 'h40 + 8 * MaxUsers; i < DescBytes; i++) begin
      if (raw[i] != 0) begin
        $error("descriptor reserved byte 0x%02x is 0x%02x", i, raw[i]);
        errors++;
      end
    end
    copy.unpack(raw);
    if (copy.sprint() != d.sprint() || copy.h_base != d.h_base || copy.cookie != d.cookie) begin
      $error("descriptor round trip differs:\n%s\n%s", d.sprint(), copy.sprint());
      errors++;
    end
  endtask

  // a descriptor that passes every check, with interference vectors in the free slots
  function automatic lup_job_desc valid_desc();
    lup_job_desc d = shaped_desc(MaxUsers - 2, 2, 13, 5, 0, 3300, 0);
    d.h_base  = 64'h0000_1000_0000_0000;
    d.y_base  = 64'h0000_2000_0000_0000;
    d.y_pitch = 64'h0000_0000_0010_0000;
    for (int u = 0; u < MaxUsers; u++) begin
      d.qm[u] = (u < d.users) ? 2 + 2 * (u % 4) : 0;
      d.llr_base[u] = 64'h0000_3000_0000_0000 + longint'(u) * 64'h0100_0000;
    end
    return d;
  endfunction

  task automatic expect_desc_error(input lup_ref_model model, input lup_job_desc d,
                                   input string label, input int expected, input int poke = -1);
    localparam longint unsigned DescAddr = 64'h0000_0400_0000_0080;
    lup_mem_image mem = new();
    int code;
    d.write_to(mem, DescAddr);
    if (poke >= 0) mem.write8(DescAddr + longint'(poke), 8'h01);
    code = model.desc_error(mem, DescAddr);
    if (code != expected) begin
      $error("descriptor %s: code 0x%02x, expected 0x%02x", label, code, expected);
      errors++;
    end
  endtask

  // every check code, and the users check and matrix region with interference vectors
  task automatic check_desc_errors();
    lup_job_desc d;
    longint unsigned h_bytes;
    expect_desc_error(fr2_model, valid_desc(), "valid", 0);
    d = valid_desc();
    d.interferers = 0;
    expect_desc_error(fr2_model, d, "without interference vectors", 0);
    d = valid_desc();
    d.users = 1;
    d.interferers = MaxUsers - 1;
    for (int u = 1; u < MaxUsers; u++) d.qm[u] = 0;
    expect_desc_error(fr2_model, d, "one user, every other slot interference", 0);
    d.interferers = MaxUsers;
    expect_desc_error(fr2_model, d, "U + K one above the user slots", CheckUsers);
    d.interferers = 255;
    expect_desc_error(fr2_model, d, "K of 255", CheckUsers);
    d = valid_desc();
    d.interferers = 3;
    expect_desc_error(fr2_model, d, "U + K = Umax + 1", CheckUsers);
    d.stride = 7;
    expect_desc_error(fr2_model, d, "U + K = Umax + 1 and a bad stride", CheckUsers);
    d = valid_desc();
    d.users = 0;
    for (int u = 0; u < MaxUsers; u++) d.qm[u] = 0;
    expect_desc_error(fr2_model, d, "no user", CheckUsers);
    d = valid_desc();
    d.symbols = JobMaxSymbols + 1;
    expect_desc_error(fr2_model, d, "symbols", CheckSymbols);
    d = valid_desc();
    d.nsc = 3300 - 6;
    expect_desc_error(fr2_model, d, "subcarriers", CheckSubcarriers);
    d = valid_desc();
    d.stride = 10;
    expect_desc_error(fr2_model, d, "stride", CheckStride);
    d = valid_desc();
    d.mode = 1;
    expect_desc_error(fr2_model, d, "beamspace in the FR2 build", 0);
    expect_desc_error(fr1_model, d, "beamspace in the FR1 build", CheckMode);
    d = valid_desc();
    d.qm[d.users] = 2;
    expect_desc_error(fr2_model, d, "bits per symbol of an interference column",
                      CheckBitsPerSymbol);
    d = valid_desc();
    d.qm[0] = 3;
    expect_desc_error(fr2_model, d, "bits per symbol 3", CheckBitsPerSymbol);

    // the matrix region ends at 2^48 with U + K columns, inside it with U
    d = valid_desc();
    h_bytes = longint'(d.basepoints()) * longint'(d.columns()) * VectorBytes;
    d.h_base = (64'(1) << 48) - h_bytes;
    expect_desc_error(fr2_model, d, "matrix region up to 2^48", 0);
    d.h_base += 128;
    expect_desc_error(fr2_model, d, "matrix region past 2^48", CheckHBase);
    d.interferers = 0;
    expect_desc_error(fr2_model, d, "same base without interference vectors", 0);
    d = valid_desc();
    d.h_base += 64;
    expect_desc_error(fr2_model, d, "h_base alignment", CheckHBase);

    d = valid_desc();
    d.y_base = (64'(1) << 48) - 128;
    expect_desc_error(fr2_model, d, "y_base", CheckYBase);
    d = valid_desc();
    d.y_pitch = 64'h0000_4000_0000_0000;
    expect_desc_error(fr2_model, d, "y_pitch", CheckYPitch);
    d = valid_desc();
    d.llr_base[1] = (64'(1) << 48) - 16;
    expect_desc_error(fr2_model, d, "LLR base", CheckLlrBase);
    d = valid_desc();
    d.llr_base[2] = d.llr_base[1] + d.llr_bytes(1) - 1;
    expect_desc_error(fr2_model, d, "LLR overlap", CheckLlrOverlap);
    d.llr_base[2] += 1;
    expect_desc_error(fr2_model, d, "LLR regions that touch", 0);
    expect_desc_error(fr2_model, valid_desc(), "byte 0x07", CheckReserved, 'h07);
    expect_desc_error(fr2_model, valid_desc(), "prior_base byte 0x3f", CheckPriorBase, 'h3f);
    expect_desc_error(fr2_model, valid_desc(), "LLR base of the last slot, inactive", 0,
                      'h40 + 8 * MaxUsers - 1);
    if (DescBytes > 'h40 + 8 * MaxUsers)
      expect_desc_error(fr2_model, valid_desc(), "last byte", CheckReserved, DescBytes - 1);
    if (MaxUsers == 8) expect_desc_error(fr2_model, valid_desc(), "byte 0x34", CheckReserved, 'h34);
  endtask

  // a pattern of eight bits-per-symbol values, repeated over every user
  function automatic void fill_qm(input int pattern[8], output int qm[MaxUsers]);
    foreach (qm[u]) qm[u] = pattern[u%8];
  endfunction

  task automatic run();
    int mixed[MaxUsers], dense[MaxUsers], three[MaxUsers], low[MaxUsers];
    fill_qm('{2, 4, 6, 8, 8, 6, 4, 2}, mixed);
    fill_qm('{8, 8, 8, 8, 8, 8, 8, 8}, dense);
    fill_qm('{8, 6, 4, 0, 0, 0, 0, 0}, three);
    fill_qm('{2, 4, 2, 4, 2, 4, 2, 4}, low);
    seed_random();
    fr2_model = new(1'b0);
    fr1_model = new(1'b1);
    check_interpolation();

    run_plant(fr2_model, "antenna stride 5 partial group", 4, mixed, 5, 0, 36, 2, 0, 1'b0);
    run_plant(fr2_model, "beamspace stride 15 full groups", 8, dense, 15, 1, 48, 2, 0, 1'b0);
    run_plant(fr2_model, "beamspace stride 15 held lanes", 3, three, 15, 1, 24, 1, 0, 1'b0);
    run_plant(fr2_model, "beamspace stride 5 eight users", 8, mixed, 5, 1, 24, 2, 0, 1'b0);
    run_plant(fr2_model, "beamspace gating", 8, low, 5, 1, 12, 2, 400, 1'b1);
    run_plant(fr1_model, "FR1 antenna stride 5", 8, mixed, 5, 0, 24, 2, 400, 1'b0);
    run_plant(fr2_model, "antenna single user", 1, mixed, 5, 0, 12, 1, 0, 1'b0);
    if (MaxUsers > 8) begin
      run_plant(fr1_model, "FR1 stride 5 sixteen users", MaxUsers, dense, 5, 0, 36, 2, 0, 1'b0);
      run_plant(fr1_model, "FR1 stride 15 sixteen users", MaxUsers, mixed, 15, 0, 48, 2, 0, 1'b0);
      run_plant(fr1_model, "FR1 stride 5 eleven users", 11, mixed, 5, 0, 24, 1, 400, 1'b0);
    end

    // after the runs above, because objects made here would move their random sequence
    check_descriptor();
    check_desc_errors();

    run_irc_plant(fr2_model, "IRC antenna stride 5", MaxUsers - 2, 2, dense, 5, 0, 36, 2);
    run_irc_plant(fr2_model, "IRC beamspace stride 15", MaxUsers - 2, 2, mixed, 15, 1, 48, 1);
    run_irc_plant(fr1_model, "IRC FR1 stride 5 one user", 1, MaxUsers - 1, dense, 5, 0, 24, 1);
    run_irc_plant(fr2_model, "IRC partial columns", MaxUsers / 2, MaxUsers / 4, mixed, 5, 1, 28, 1);
    if (MaxUsers > 8) run_irc_plant(fr1_model, "IRC FR1 twelve users", 12, 4, dense, 15, 0, 36, 2);

    finish_test(errors);
  endtask

  initial run();

endmodule
