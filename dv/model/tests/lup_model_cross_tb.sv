module lup_model_cross_tb;

  import lup_dv_pkg::lup_job_desc;
  import lup_dv_pkg::lup_mem_image;
  import lup_dv_pkg::VectorBytes;
  import lup_dv_pkg::OptionSoftInput;
  import lup_dv_pkg::PriorHeaderSize;
  import lup_dv_pkg::PriorWordBytes;
  import lup_model_pkg::*;
  import lup_model_test_pkg::*;

  localparam int MaxReports = 20;
  localparam int MaxMatrices = 16;

  lup_ref_model model;
  lup_ref_model model_ungated;
  lup_ref_model model_fr1;
  string case_dir = "dv/tests/cases";
  int fd;
  string file_name;
  int mismatches = 0;

  // case file reading

  function automatic longint read_value();
    longint value;
    if ($fscanf(fd, "%d", value) != 1) $fatal(1, "%s: integer expected", file_name);
    return value;
  endfunction

  function automatic string read_word();
    string word;
    if ($fscanf(fd, "%s", word) != 1) $fatal(1, "%s: word expected", file_name);
    return word;
  endfunction

  function automatic int open_cases(string stage);
    string title;
    string line;
    int cases;
    file_name = {case_dir, "/model_", stage, ".txt"};
    fd = $fopen(file_name, "r");
    if (fd == 0) $fatal(1, "cannot open %s", file_name);
    title = read_word();
    // a note line ahead of the title
    while (title == "#") begin
      void'($fgets(line, fd));
      title = read_word();
    end
    cases = int'(read_value());
    if (title != stage || cases <= 0) $fatal(1, "%s: bad title %s %0d", file_name, title, cases);
    return cases;
  endfunction

  function automatic void expect_word(string expected);
    string word = read_word();
    if (word != expected) $fatal(1, "%s: found %s where %s belongs", file_name, word, expected);
  endfunction

  // a file with more cases than its title counts is stale
  function automatic void close_cases();
    string word;
    if ($fscanf(fd, "%s", word) == 1) $fatal(1, "%s: %s past the last case", file_name, word);
    $fclose(fd);
  endfunction

  // a value outside s16 would wrap here but not in the NumPy model
  function automatic shortint read_s16();
    longint value = read_value();
    if (value < -32768 || value > 32767) $fatal(1, "%s: %0d is not an s16 value", file_name, value);
    return shortint'(value);
  endfunction

  function automatic void read_vector(output shortint re[Antennas], output shortint im[Antennas]);
    foreach (re[b]) re[b] = read_s16();
    foreach (im[b]) im[b] = read_s16();
  endfunction

  function automatic void read_matrix(output shortint re[Antennas][MaxUsers],
                                      output shortint im[Antennas][MaxUsers]);
    foreach (re[b, u]) re[b][u] = read_s16();
    foreach (im[b, u]) im[b][u] = read_s16();
  endfunction

  function automatic void read_terms(output int unsigned terms[MaxUsers]);
    foreach (terms[u]) terms[u] = 32'(read_value());
  endfunction

  function automatic void read_users(output shortint values[MaxUsers]);
    foreach (values[u]) values[u] = shortint'(read_value());
  endfunction

  // comparison against the NumPy model

  function automatic void check(string where, longint model_value, longint numpy_value);
    if (model_value == numpy_value) return;
    mismatches++;
    if (mismatches <= MaxReports)
      $error("%s: model %0d, NumPy %0d", where, model_value, numpy_value);
  endfunction

  task automatic run_fft();
    int cases = open_cases("fft");
    for (int c = 0; c < cases; c++) begin
      string name;
      shortint xr[Antennas], xi[Antennas], er[Antennas], ei[Antennas], yr[Antennas], yi[Antennas];
      int sat;
      expect_word("case");
      name = read_word();
      read_vector(xr, xi);
      read_vector(er, ei);
      model.fft64(1'b1, xr, xi, yr, yi, sat);
      for (int k = 0; k < Antennas; k++) begin
        check($sformatf("fft %s cycle %0d re", name, k), longint'(yr[k]), longint'(er[k]));
        check($sformatf("fft %s cycle %0d im", name, k), longint'(yi[k]), longint'(ei[k]));
      end
      check($sformatf("fft %s saturations", name), longint'(sat), read_value());
    end
    close_cases();
    $display("fft: %0d cases", cases);
  endtask

  function automatic void check_w(string label, string name, shortint wr[Antennas][MaxUsers],
                                  shortint wi[Antennas][MaxUsers], shortint ewr[Antennas][MaxUsers],
                                  shortint ewi[Antennas][MaxUsers]);
    foreach (wr[b, u]) begin
      check($sformatf("%s %s W[%0d][%0d] re", label, name, b, u), longint'(wr[b][u]),
            longint'(ewr[b][u]));
      check($sformatf("%s %s W[%0d][%0d] im", label, name, b, u), longint'(wi[b][u]),
            longint'(ewi[b][u]));
    end
  endfunction

  // the users of the last basepoint that the model marks unresolved, one flag a slot
  function automatic void check_unresolved(string label, string name);
    for (int u = 0; u < MaxUsers; u++)
    check($sformatf("%s %s user %0d unresolved", label, name, u),
          longint'(model.last_unresolved[u]), read_value());
  endfunction

  // one basepoint case from its H rows on: W, terms, event counts and unresolved users against
  // the file
  task automatic check_bpu_case(string label, string name, int users, int columns,
                                int unsigned noise_var, output int sat, output int floors);
    shortint hr[Antennas][MaxUsers], hi[Antennas][MaxUsers];
    shortint ewr[Antennas][MaxUsers], ewi[Antennas][MaxUsers];
    shortint wr[Antennas][MaxUsers], wi[Antennas][MaxUsers];
    int unsigned einv[MaxUsers], esinr[MaxUsers], inv_bias[MaxUsers], sinr[MaxUsers];
    read_matrix(hr, hi);
    read_matrix(ewr, ewi);
    read_terms(einv);
    read_terms(esinr);
    model.bpu(users, columns, noise_var, hr, hi, wr, wi, inv_bias, sinr, sat, floors);
    check_w(label, name, wr, wi, ewr, ewi);
    for (int u = 0; u < MaxUsers; u++) begin
      check($sformatf("%s %s user %0d inv_bias", label, name, u), longint'(inv_bias[u]),
            longint'(einv[u]));
      check($sformatf("%s %s user %0d sinr", label, name, u), longint'(sinr[u]),
            longint'(esinr[u]));
    end
    check($sformatf("%s %s saturations", label, name), longint'(sat), read_value());
    check($sformatf("%s %s floors", label, name), longint'(floors), read_value());
    check_unresolved(label, name);
  endtask

  task automatic run_bpu();
    int cases = open_cases("bpu");
    for (int c = 0; c < cases; c++) begin
      string name;
      int users;
      int unsigned noise_var;
      int sat, floors;
      expect_word("case");
      name = read_word();
      users = int'(read_value());
      noise_var = 32'(read_value());
      check_bpu_case("bpu", name, users, users, noise_var, sat, floors);
    end
    close_cases();
    $display("bpu: %0d cases", cases);
  endtask

  // basepoint unit with interference vectors in the columns from `users` to `columns` - 1
  task automatic run_irc();
    int cases = open_cases("irc");
    for (int c = 0; c < cases; c++) begin
      string name;
      int users, columns;
      int unsigned noise_var;
      int sat, floors;
      expect_word("case");
      name = read_word();
      users = int'(read_value());
      columns = int'(read_value());
      noise_var = 32'(read_value());
      if (users < 1 || columns <= users || columns > MaxUsers)
        $fatal(1, "%s: case %s has %0d users in %0d columns", file_name, name, users, columns);
      check_bpu_case("irc", name, users, columns, noise_var, sat, floors);
      $display("irc %s: %0d users, %0d columns, %0d saturations, %0d floors", name, users, columns,
               sat, floors);
    end
    close_cases();
    $display("irc: %0d cases", cases);
  endtask

  task automatic run_eq();
    shortint mwr[MaxMatrices][Antennas][MaxUsers];
    shortint mwi[MaxMatrices][Antennas][MaxUsers];
    int cases = open_cases("eq");
    int done = 0;
    while (done < cases) begin
      string word = read_word();
      if (word == "matrix") begin
        int index = int'(read_value());
        if (index < 0 || index >= MaxMatrices) $fatal(1, "%s: matrix %0d", file_name, index);
        read_matrix(mwr[index], mwi[index]);
      end else if (word == "case") begin
        string name = read_word();
        int index = int'(read_value());
        int users = int'(read_value());
        int unsigned thr_data = 32'(read_value());
        int unsigned thr_matrix = 32'(read_value());
        bit gating = read_value() != 0;
        shortint yr[Antennas], yi[Antennas], xr[MaxUsers], xi[MaxUsers];
        shortint exr[MaxUsers], exi[MaxUsers];
        int sat, gated;
        if (index < 0 || index >= MaxMatrices) $fatal(1, "%s: matrix %0d", file_name, index);
        read_vector(yr, yi);
        read_users(exr);
        read_users(exi);
        if (gating)
          model.eq_lane(users, thr_data, thr_matrix, yr, yi, mwr[index], mwi[index], xr, xi, sat,
                        gated);
        else
          model_ungated.eq_lane(users, thr_data, thr_matrix, yr, yi, mwr[index], mwi[index], xr, xi,
                                sat, gated);
        // the NumPy model forms every column, and columns from `users` on have no estimate
        for (int u = 0; u < MaxUsers; u++) begin
          check($sformatf("eq %s user %0d re", name, u), longint'(xr[u]),
                (u < users) ? longint'(exr[u]) : 0);
          check($sformatf("eq %s user %0d im", name, u), longint'(xi[u]),
                (u < users) ? longint'(exi[u]) : 0);
        end
        check($sformatf("eq %s saturations", name), longint'(sat), read_value());
        check($sformatf("eq %s gated", name), longint'(gated), read_value());
        done++;
      end else begin
        $fatal(1, "%s: unexpected %s", file_name, word);
      end
    end
    close_cases();
    $display("eq: %0d cases", cases);
  endtask

  task automatic run_llr();
    int cases = open_cases("llr");
    for (int c = 0; c < cases; c++) begin
      string name;
      int users;
      int qm[MaxUsers];
      shortint xr[MaxUsers], xi[MaxUsers], ezr[MaxUsers], ezi[MaxUsers], zr[MaxUsers], zi[MaxUsers];
      int unsigned inv_bias[MaxUsers], sinr[MaxUsers];
      byte llr [MaxUsers][MaxBitsPerSymbol];
      int  sat;
      expect_word("case");
      name  = read_word();
      users = int'(read_value());
      foreach (qm[u]) qm[u] = int'(read_value());
      read_users(xr);
      read_users(xi);
      read_terms(inv_bias);
      read_terms(sinr);
      read_users(ezr);
      read_users(ezi);
      model.llr_lane(users, qm, xr, xi, inv_bias, sinr, llr, zr, zi, sat);
      for (int u = 0; u < MaxUsers; u++) begin
        check($sformatf("llr %s user %0d z re", name, u), longint'(zr[u]), longint'(ezr[u]));
        check($sformatf("llr %s user %0d z im", name, u), longint'(zi[u]), longint'(ezi[u]));
      end
      for (int u = 0; u < MaxUsers; u++) begin
        for (int q = 0; q < MaxBitsPerSymbol; q++)
        check($sformatf("llr %s user %0d bit %0d", name, u, q), longint'(llr[u][q]), read_value());
      end
      check($sformatf("llr %s saturations", name), longint'(sat), read_value());
    end
    close_cases();
    $display("llr: %0d cases", cases);
  endtask

  task automatic run_interp();
    int sampled_rows[4] = '{0, 21, 42, 63};
    shortint bwr[BasepointUnits][Antennas][MaxUsers];
    shortint bwi[BasepointUnits][Antennas][MaxUsers];
    int unsigned binv[BasepointUnits][MaxUsers];
    int unsigned bsinr[BasepointUnits][MaxUsers];
    int cases = open_cases("interp");
    expect_word("basepoints");
    foreach (bwr[k, b, u]) bwr[k][b][u] = shortint'(read_value());
    foreach (bwi[k, b, u]) bwi[k][b][u] = shortint'(read_value());
    foreach (binv[k, u]) binv[k][u] = 32'(read_value());
    foreach (bsinr[k, u]) bsinr[k][u] = 32'(read_value());
    for (int c = 0; c < cases; c++) begin
      string name;
      int stride, valid_lanes, lane;
      shortint wr[Antennas][MaxUsers], wi[Antennas][MaxUsers];
      int unsigned inv_bias[MaxUsers], sinr[MaxUsers];
      expect_word("case");
      name = read_word();
      stride = int'(read_value());
      valid_lanes = int'(read_value());
      lane = int'(read_value());
      model.interp(stride, valid_lanes, lane, bwr, bwi, binv, bsinr, wr, wi, inv_bias, sinr);
      foreach (sampled_rows[i]) begin
        for (int u = 0; u < MaxUsers; u++)
        check($sformatf("interp %s W[%0d][%0d] re", name, sampled_rows[i], u),
              longint'(wr[sampled_rows[i]][u]), read_value());
      end
      foreach (sampled_rows[i]) begin
        for (int u = 0; u < MaxUsers; u++)
        check($sformatf("interp %s W[%0d][%0d] im", name, sampled_rows[i], u),
              longint'(wi[sampled_rows[i]][u]), read_value());
      end
      for (int u = 0; u < MaxUsers; u++)
      check($sformatf("interp %s user %0d inv_bias", name, u), longint'(inv_bias[u]), read_value());
      for (int u = 0; u < MaxUsers; u++)
      check($sformatf("interp %s user %0d sinr", name, u), longint'(sinr[u]), read_value());
    end
    close_cases();
    $display("interp: %0d cases", cases);
  endtask

  // soft mapper of one user's prior bytes
  task automatic run_soft_map();
    int cases = open_cases("soft_map");
    for (int c = 0; c < cases; c++) begin
      string name;
      int qm;
      byte prior[MaxBitsPerSymbol];
      shortint xh_re, xh_im;
      int unsigned e;
      expect_word("case");
      name = read_word();
      qm   = int'(read_value());
      foreach (prior[q]) prior[q] = byte'(read_value());
      model.soft_map(qm, prior, xh_re, xh_im, e);
      check($sformatf("soft_map %s xh re", name), longint'(xh_re), read_value());
      check($sformatf("soft_map %s xh im", name), longint'(xh_im), read_value());
      check($sformatf("soft_map %s e", name), longint'(e), read_value());
    end
    close_cases();
    $display("soft_map: %0d cases", cases);
  endtask

  // basepoint unit of a soft-input job: W, inverse bias, mu, T, n, event counts and unresolved
  // users
  task automatic run_soft_bpu();
    int cases = open_cases("soft_bpu");
    for (int c = 0; c < cases; c++) begin
      string name;
      int users, columns;
      int unsigned noise_var;
      int unsigned precision[MaxUsers];
      longint loadings[MaxUsers];
      shortint hr[Antennas][MaxUsers], hi[Antennas][MaxUsers];
      shortint ewr[Antennas][MaxUsers], ewi[Antennas][MaxUsers];
      shortint wr[Antennas][MaxUsers], wi[Antennas][MaxUsers];
      shortint t_re[MaxUsers][MaxUsers], t_im[MaxUsers][MaxUsers];
      int unsigned einv[MaxUsers], emu[MaxUsers], en[MaxUsers];
      int unsigned inv_bias[MaxUsers], mu[MaxUsers], n[MaxUsers];
      int sat, floors;
      expect_word("case");
      name = read_word();
      users = int'(read_value());
      columns = int'(read_value());
      noise_var = 32'(read_value());
      read_terms(precision);
      read_matrix(hr, hi);
      read_matrix(ewr, ewi);
      read_terms(einv);
      read_terms(emu);
      model.job_loadings(users, columns, noise_var, 1'b1, precision, loadings);
      model.bpu_soft(users, columns, noise_var, loadings, 1'b1, hr, hi, wr, wi, inv_bias, mu, t_re,
                     t_im, n, sat, floors);
      check_w("soft_bpu", name, wr, wi, ewr, ewi);
      foreach (t_re[u, j])
      check($sformatf("soft_bpu %s T[%0d][%0d] re", name, u, j), longint'(t_re[u][j]),
            read_value());
      foreach (t_im[u, j])
      check($sformatf("soft_bpu %s T[%0d][%0d] im", name, u, j), longint'(t_im[u][j]),
            read_value());
      read_terms(en);
      for (int u = 0; u < MaxUsers; u++) begin
        check($sformatf("soft_bpu %s user %0d inv_bias", name, u), longint'(inv_bias[u]),
              longint'(einv[u]));
        check($sformatf("soft_bpu %s user %0d mu", name, u), longint'(mu[u]), longint'(emu[u]));
        check($sformatf("soft_bpu %s user %0d n", name, u), longint'(n[u]), longint'(en[u]));
      end
      check($sformatf("soft_bpu %s saturations", name), longint'(sat), read_value());
      check($sformatf("soft_bpu %s floors", name), longint'(floors), read_value());
      check_unresolved("soft_bpu", name);
      $display("soft_bpu %s: %0d users, %0d columns, %0d saturations, %0d floors", name, users,
               columns, sat, floors);
    end
    close_cases();
    $display("soft_bpu: %0d cases", cases);
  endtask

  // Whole jobs with channel sets, or with soft input. The inputs go through the descriptor
  // class and the memory image as the bench places them, and every estimate, LLR and count is
  // compared. A case of the soft stage gives its options word after the basepoint count, the
  // precisions of every user slot after the bits per symbol, and each user's priors after the
  // received vectors in the order of its LLRs. The ignored bytes of the prior words hold a
  // nonzero pattern, so that a model that reads them departs from NumPy.
  task automatic run_cs(input string stage = "cs");
    localparam longint unsigned DescAddr = 64'h0000_0000_0000_1000;
    localparam longint unsigned HBase = 64'h0000_0010_0000_0000;
    localparam longint unsigned YBase = 64'h0000_0020_0000_0000;
    localparam longint unsigned LlrBase = 64'h0000_0030_0000_0000;
    localparam longint unsigned PriorBase = 64'h0000_0040_0000_0000;
    bit soft_case = stage == "soft";
    int cases = open_cases(stage);
    for (int c = 0; c < cases; c++) begin
      string name;
      bit fr1;
      int sets, basepoints, code;
      lup_job_desc   d = new();
      lup_job_desc   fetched = new();
      lup_mem_image  mem = new();
      lup_ref_result res;
      shortint h_re[][Antennas], h_im[][Antennas], y_re[][Antennas], y_im[][Antennas];
      longint counts[7];
      longint expected[7];
      string count_names[7] = '{
          "FFT saturations",
          "BPU saturations",
          "EQ saturations",
          "LLR saturations",
          "floors",
          "gated",
          "matrices"
      };

      expect_word("case");
      name = read_word();
      fr1 = read_value() != 0;
      if (soft_case) begin
        model.soft_build = 1'b1;
        model_fr1.soft_build = 1'b1;
      end
      d.users = int'(read_value());
      d.interferers = int'(read_value());
      d.symbols = int'(read_value());
      d.stride = int'(read_value());
      d.mode = int'(read_value());
      d.nsc = int'(read_value());
      d.noise_var = 32'(read_value());
      d.thr_data = 32'(read_value());
      d.thr_matrix = 32'(read_value());
      d.set_starts = 32'(read_value());
      sets = int'(read_value());
      basepoints = int'(read_value());
      if (soft_case) begin
        longint options = read_value();
        if (options != 0 && options != OptionSoftInput)
          $fatal(1, "%s: case %s has options %0d", file_name, name, options);
        d.options = int'(options);
        d.prior_base = d.soft_input() ? PriorBase : 0;
      end
      foreach (d.qm[u]) d.qm[u] = int'(read_value());
      if (soft_case) begin
        longint unsigned precisions[MaxUsers];
        foreach (precisions[u]) precisions[u] = 64'(read_value());
        if (d.soft_input()) begin
          foreach (precisions[u]) mem.write_word(PriorBase + longint'(2 * u), precisions[u], 2);
          for (int i = 2 * MaxUsers; i < PriorHeaderSize; i++) mem.write8(PriorBase + 64'(i), 0);
        end else begin
          foreach (precisions[u])
          if (precisions[u] != 0)
            $fatal(1, "%s: case %s has a precision without soft input", file_name, name);
        end
      end
      d.h_base  = HBase;
      d.y_base  = YBase;
      d.y_pitch = longint'(d.nsc) * VectorBytes + 128;
      for (int u = 0; u < MaxUsers; u++) d.llr_base[u] = LlrBase + longint'(u) * 64'h0100_0000;
      check($sformatf("%s %s sets", stage, name), d.sets(), sets);
      check($sformatf("%s %s basepoints", stage, name), d.basepoints(), basepoints);

      // the descriptor as the block reads it
      d.write_to(mem, DescAddr);
      code = fr1 ? model_fr1.job_error(mem, DescAddr) : model.job_error(mem, DescAddr);
      check($sformatf("%s %s descriptor check", stage, name), code, 0);
      fetched.read_from(mem, DescAddr);
      check($sformatf("%s %s set starts read back", stage, name), fetched.set_starts,
            d.set_starts);
      check($sformatf("%s %s options read back", stage, name), fetched.options, d.options);
      check($sformatf("%s %s prior_base read back", stage, name), fetched.prior_base,
            d.prior_base);

      // estimates [set][basepoint][column], then the received vectors [symbol][subcarrier]
      h_re = new[sets * basepoints * d.columns()];
      h_im = new[sets * basepoints * d.columns()];
      foreach (h_re[n, b]) h_re[n][b] = read_s16();
      foreach (h_im[n, b]) h_im[n][b] = read_s16();
      foreach (h_re[n]) begin
        int set = n / (basepoints * d.columns());
        int p = (n / d.columns()) % basepoints;
        longint unsigned addr = d.h_addr(p, n % d.columns(), set);
        for (int b = 0; b < Antennas; b++)
        mem.write_cplx(addr + longint'(4 * b), h_re[n][b], h_im[n][b]);
      end
      y_re = new[d.symbols * d.nsc];
      y_im = new[d.symbols * d.nsc];
      foreach (y_re[n, b]) y_re[n][b] = read_s16();
      foreach (y_im[n, b]) y_im[n][b] = read_s16();
      foreach (y_re[n]) begin
        longint unsigned addr = d.y_addr(n / d.nsc, n % d.nsc);
        for (int b = 0; b < Antennas; b++)
        mem.write_cplx(addr + longint'(4 * b), y_re[n][b], y_im[n][b]);
      end
      if (d.soft_input()) begin
        for (int s = 0; s < d.symbols; s++)
        for (int g = 0; g < d.groups(); g++)
        for (int u = 0; u < d.users; u++)
        for (int i = 0; i < PriorWordBytes; i++)
        mem.write8(d.prior_word_addr(u, s, g) + 64'(i), 8'(8'h5a ^ i));
        for (int u = 0; u < d.users; u++)
        for (int s = 0; s < d.symbols; s++)
        for (int k = 0; k < d.nsc; k++)
        for (int q = 0; q < d.qm[u]; q++) begin
          longint value = read_value();
          if (value < -128 || value > 127)
            $fatal(1, "%s: prior %0d is not an s8 value", file_name, value);
          mem.write8(d.prior_addr(u, s, k, q), 8'(value));
        end
      end

      res = fr1 ? model_fr1.run_job(fetched, mem) : model.run_job(fetched, mem);

      for (int u = 0; u < d.users; u++) begin
        int estimates = d.symbols * d.nsc;
        if (res.z_re[u].size() != estimates || res.llr[u].size() != int'(d.llr_bytes(u)))
          $fatal(
              1,
              "%s %s: user %0d has %0d estimates and %0d LLRs",
              stage,
              name,
              u,
              res.z_re[u].size(),
              res.llr[u].size()
          );
        for (int n = 0; n < estimates; n++)
        check($sformatf(
              "%s %s user %0d symbol %0d subcarrier %0d z re", stage, name, u, n / d.nsc, n % d.nsc),
              longint'(res.z_re[u][n] * 8192.0), read_value());
        for (int n = 0; n < estimates; n++)
        check($sformatf(
              "%s %s user %0d symbol %0d subcarrier %0d z im", stage, name, u, n / d.nsc, n % d.nsc),
              longint'(res.z_im[u][n] * 8192.0), read_value());
        for (int i = 0; i < int'(d.llr_bytes(u)); i++)
        check($sformatf("%s %s user %0d LLR byte %0d", stage, name, u, i), longint'(res.llr[u][i]),
              read_value());
      end
      counts = '{
          res.fft_saturations,
          res.bpu_saturations,
          res.eq_saturations,
          res.llr_saturations,
          res.floors,
          res.gated,
          res.matrices
      };
      foreach (counts[i]) begin
        expected[i] = read_value();
        check($sformatf("%s %s %s", stage, name, count_names[i]), counts[i], expected[i]);
      end
      check($sformatf("%s %s saturations", stage, name), longint'(res.saturations),
            expected[0] + expected[1] + expected[2] + expected[3]);
      $display("%s %s: %0d sets, %0d matrices, %0d saturations, %0d floors, %0d gated", stage, name, sets,
               res.matrices, res.saturations, res.floors, res.gated);
    end
    close_cases();
    $display("%s: %0d cases", stage, cases);
  endtask

  task automatic run();
    void'($value$plusargs("cases=%s", case_dir));
    model = new(1'b0);
    model_ungated = new(1'b1);
    model_fr1 = new(1'b1);
    if ($test$plusargs("soft")) begin
      run_soft_map();
      run_soft_bpu();
      run_cs("soft");
    end else if ($test$plusargs("cs")) begin
      run_cs();
    end else begin
      run_fft();
      if ($test$plusargs("irc")) begin
        run_irc();
      end else begin
        run_bpu();
        run_eq();
        run_llr();
        run_interp();
      end
    end
    if (mismatches == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", mismatches);
    $finish;
  endtask

  initial run();

endmodule
