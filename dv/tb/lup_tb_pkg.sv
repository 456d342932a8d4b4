package lup_tb_pkg;

  import lup_dv_pkg::*;

  localparam real Pi = 3.14159265358979323846;
  localparam real FullScale = 32768.0;
  localparam real NominalPower = 1.0 / 4096.0;
  localparam real NoiseLsbInv = 1073741824.0;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespExokay = 2'b01;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam int unsigned MaxReports = 20;
  localparam int unsigned MaxRepeats = 3;

  // normal cyclic prefix, 144 of 2048 samples of the useful symbol
  localparam real SymbolPerUseful = 2192.0 / 2048.0;

  // splitmix64, so that every simulator draws the same sequence
  class lup_rng;
    protected longint unsigned state;

    function new(longint unsigned seed);
      state = seed;
    endfunction

    function longint unsigned next64();
      longint unsigned z;
      state += 64'h9e37_79b9_7f4a_7c15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
      z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
      return z ^ (z >> 31);
    endfunction

    function int unsigned below(int unsigned n);
      return int'(next64() % longint'(n));
    endfunction

    // uniform in (0, 1)
    function real uniform();
      return (real'(next64() >> 11) + 0.5) / 9007199254740992.0;
    endfunction

    function real gauss();
      real radius = $sqrt(-2.0 * $ln(uniform()));
      return radius * $cos(2.0 * Pi * uniform());
    endfunction
  endclass

  // error sink shared by the bench components
  class lup_report;
    int    errors;
    int    waived;
    bit    expect_errors;
    string messages[$];
    int    kind_count[string];
    string waivers[$];

    function new();
      string text;
      errors = 0;
      waived = 0;
      expect_errors = 1'b0;

      // +waive=TEXT,TEXT demotes errors whose kind contains TEXT, to see past a known fault
      if ($value$plusargs("waive=%s", text)) begin
        int start = 0;
        for (int i = 0; i <= text.len(); i++) begin
          if (i == text.len() || text[i] == ",") begin
            if (i > start) waivers.push_back(text.substr(start, i - 1));
            start = i + 1;
          end
        end
      end
    endfunction

    protected function bit is_waived(string kind);
      foreach (waivers[w]) begin
        for (int i = 0; i + waivers[w].len() <= kind.len(); i++)
        if (kind.substr(i, i + waivers[w].len() - 1) == waivers[w]) return 1'b1;
      end
      return 1'b0;
    endfunction

    // every error counts, and each kind is printed only a few times
    function void error(string text, string kind = "");
      int seen;
      if (kind == "") kind = text;
      if (is_waived(kind)) begin
        if (waived++ == 0) $display("report: waived by +waive: %s", text);
        return;
      end
      errors++;
      seen = kind_count.exists(kind) ? kind_count[kind] : 0;
      kind_count[kind] = seen + 1;
      if (seen >= int'(MaxRepeats)) return;
      if (messages.size() < MaxReports) messages.push_back(text);
      if (expect_errors) return;
      $error("%s", text);
    endfunction

    function void summary();
      if (waived > 0) $display("report: %0d errors waived by +waive", waived);
      foreach (kind_count[kind])
      if (kind_count[kind] > int'(MaxRepeats))
        $display("report: %0d more of: %s", kind_count[kind] - int'(MaxRepeats), kind);
    endfunction

    function void clear();
      errors = 0;
      messages.delete();
      kind_count.delete();
    endfunction
  endclass

  // one region a job may write
  class lup_shadow_region;
    int              job;
    string           name;
    longint unsigned lo;
    longint unsigned hi;
    bit              seen   [];
    longint unsigned writes;

    function new(int job_id, string region_name, longint unsigned start, longint unsigned len);
      job = job_id;
      name = region_name;
      lo = start;
      hi = start + len;
      seen = new[int'(len)];
      writes = 0;
    endfunction

    function bit holds(longint unsigned addr);
      return addr >= lo && addr < hi;
    endfunction

    function longint unsigned unwritten();
      longint unsigned count = 0;
      foreach (seen[i]) count += longint'(!seen[i]);
      return count;
    endfunction

    function longint unsigned first_unwritten();
      foreach (seen[i]) if (!seen[i]) return lo + longint'(i);
      return hi;
    endfunction
  endclass

  // allowed write regions per job; every byte outside them or written twice is an error
  class lup_shadow_map;
    lup_shadow_region regions  [$];
    lup_report        report;
    bit               enabled;
    protected int     last_hit;

    function new(lup_report sink);
      report   = sink;
      enabled  = 1'b1;
      last_hit = 0;
    endfunction

    function lup_shadow_region add(int job, string name, longint unsigned lo, longint unsigned len);
      lup_shadow_region region = new(job, name, lo, len);
      regions.push_back(region);
      return region;
    endfunction

    function void remove_job(int job);
      for (int i = regions.size() - 1; i >= 0; i--) if (regions[i].job == job) regions.delete(i);
      last_hit = 0;
    endfunction

    function lup_shadow_region find(int job, string name);
      foreach (regions[i]) if (regions[i].job == job && regions[i].name == name) return regions[i];
      return null;
    endfunction

    function void clear();
      regions.delete();
      last_hit = 0;
    endfunction

    function void note_write(longint unsigned addr);
      lup_shadow_region region = null;
      if (!enabled) return;
      if (last_hit < regions.size() && regions[last_hit].holds(addr)) begin
        region = regions[last_hit];
      end else begin
        foreach (regions[i]) begin
          if (regions[i].holds(addr)) begin
            region   = regions[i];
            last_hit = i;
            break;
          end
        end
      end
      if (region == null) begin
        report.error($sformatf("shadow: write to 0x%012x outside every allowed region", addr),
                     "shadow: write outside every allowed region");
        return;
      end

      // regions of two jobs may overlap; the write counts for one that has not seen the byte
      if (region.seen[addr-region.lo]) begin
        foreach (regions[i]) begin
          if (regions[i].holds(addr) && !regions[i].seen[addr-regions[i].lo]) begin
            region = regions[i];
            break;
          end
        end
      end
      if (region.seen[addr-region.lo]) begin
        report.error(
            $sformatf(
            "shadow: byte 0x%012x of job %0d %s written twice", addr, region.job, region.name),
            "shadow: byte written twice");
      end
      region.seen[addr-region.lo] = 1'b1;
      region.writes++;
    endfunction
  endclass

  // address range that answers with an error response
  class lup_error_range;
    bit                    is_write;
    longint unsigned       lo;
    longint unsigned       hi;
    logic            [1:0] resp;
    int                    hits_left;
    int                    beat;
  endclass

  // settings and state of the AXI memory model
  class lup_axi_mem_cfg;
    lup_mem_image    mem;
    lup_shadow_map   shadow;
    lup_report       report;
    lup_rng          rng;

    int              read_latency;
    int              write_latency;
    int unsigned     drop_period;
    bit              stall_reads;
    bit              stall_read_data;
    bit              stall_writes;
    bit              stall_write_resp;
    bit              aw_waits_w;
    lup_error_range  error_ranges           [$];
    int              read_error_countdown;
    int              write_error_countdown;
    int unsigned     max_read_outstanding;
    int unsigned     max_write_outstanding;

    longint unsigned read_bursts;
    longint unsigned read_beats;
    longint unsigned write_bursts;
    longint unsigned write_beats;
    longint unsigned read_errors_sent;
    longint unsigned write_errors_sent;
    int unsigned     peak_read_outstanding;
    int unsigned     peak_write_outstanding;

    function new(longint unsigned seed);
      report = new();
      mem = new();
      shadow = new(report);
      rng = new(seed);
      read_latency = 200;
      write_latency = 50;
      drop_period = 8;
      stall_reads = 1'b0;
      stall_read_data = 1'b0;
      stall_writes = 1'b0;
      stall_write_resp = 1'b0;
      aw_waits_w = 1'b0;
      read_error_countdown = -1;
      write_error_countdown = -1;
      max_read_outstanding = 16;
      max_write_outstanding = (MaxUsers > 8) ? 64 : 32;
      clear_counters();
    endfunction

    function void clear_counters();
      read_bursts = 0;
      read_beats = 0;
      write_bursts = 0;
      write_beats = 0;
      read_errors_sent = 0;
      write_errors_sent = 0;
      peak_read_outstanding = 0;
      peak_write_outstanding = 0;
    endfunction

    // true in the cycles a ready or valid is dropped
    function bit drop();
      if (drop_period == 0) return 1'b0;
      return rng.below(drop_period) == 0;
    endfunction

    // hits limits the range to its first bursts, -1 for every burst. beat limits the error
    // of a read burst to that beat, -1 for every beat.
    function void add_error_range(bit is_write, longint unsigned lo, longint unsigned len,
                                  logic [1:0] resp = 2'b10, int hits = -1, int beat = -1);
      lup_error_range range = new();
      range.is_write = is_write;
      range.lo = lo;
      range.hi = lo + len;
      range.resp = resp;
      range.hits_left = hits;
      range.beat = beat;
      error_ranges.push_back(range);
    endfunction

    function logic [1:0] range_resp(bit is_write, longint unsigned lo, longint unsigned len,
                                    output int beat);
      beat = -1;
      foreach (error_ranges[i]) begin
        if (error_ranges[i].is_write == is_write && lo < error_ranges[i].hi &&
            lo + len > error_ranges[i].lo && error_ranges[i].hits_left != 0) begin
          if (error_ranges[i].hits_left > 0) error_ranges[i].hits_left--;
          beat = error_ranges[i].beat;
          return error_ranges[i].resp;
        end
      end
      return RespOkay;
    endfunction

    // the answer to a write burst, from the bytes its strobes enable
    function logic [1:0] strobed_resp(const ref longint unsigned addrs[$]);
      foreach (error_ranges[i]) begin
        if (!error_ranges[i].is_write || error_ranges[i].hits_left == 0) continue;
        foreach (addrs[j]) begin
          if (addrs[j] >= error_ranges[i].lo && addrs[j] < error_ranges[i].hi) begin
            if (error_ranges[i].hits_left > 0) error_ranges[i].hits_left--;
            return error_ranges[i].resp;
          end
        end
      end
      return RespOkay;
    endfunction
  endclass

  // transmitter, channel and front end of the uplink slot
  class lup_plant;
    localparam int unsigned Sources = 2 * MaxUsers;

    bit               los;
    real              snr_db;
    real              est_snr_db;
    bit               noiseless;
    bit               perfect_estimate;
    real              gain_spread_db;
    real              level_db;
    real              spacing_hz;
    real              delay_spread_s;
    int               same_beam_users;
    bit               same_beam_apart;
    bit               single_path;
    real              pair_offset;
    string            dump_prefix;

    // largest Doppler shift of a path, 0 for a static channel
    real              doppler_hz;

    // soft input: mutual information of each prior, and the precisions written in the header
    real              prior_info;
    int unsigned      precision        [MaxUsers];
    byte              prior            [MaxUsers] [$];

    // interferers of a second cell, one for each interference vector of the job
    int               interferer_qm;
    real              interferer_level_db;
    int               interferer_user;
    int               zero_vector;

    // drawn per slot
    real              gain             [MaxUsers];
    real              noise_var;
    longint unsigned  saturations;
    byte unsigned     bits             [MaxUsers] [$];
    real              sym_re           [MaxUsers] [$];
    real              sym_im           [MaxUsers] [$];
    real              interferer_gain  [MaxUsers];
    real              interferer_re    [MaxUsers] [$];
    real              interferer_im    [MaxUsers] [$];
    int               sets;
    int               set_first        [JobSymbols];
    int               set_middle       [JobSymbols];

    protected lup_rng rng;
    protected longint unsigned interference_seed;
    protected longint unsigned motion_seed;
    protected longint unsigned set_error_seed;
    protected longint unsigned prior_seed;
    protected int     path_count       [Sources];
    protected real    path_re          [Sources] [$];
    protected real    path_im          [Sources] [$];
    protected real    path_delay       [Sources] [$];
    protected real    steer_re         [Sources] [$];
    protected real    steer_im         [Sources] [$];
    protected real    path_doppler     [Sources] [$];
    protected real    path_sine        [Sources] [$];

    function new(longint unsigned seed);
      rng = new(seed);
      interference_seed = seed ^ 64'h6a09_e667_f3bc_c908;
      motion_seed = seed ^ 64'hbb67_ae85_84ca_a73b;
      set_error_seed = seed ^ 64'h3c6e_f372_fe94_f82b;
      los = 1'b0;
      snr_db = 30.0;
      est_snr_db = 30.0;
      noiseless = 1'b0;
      perfect_estimate = 1'b0;
      gain_spread_db = 3.0;
      level_db = 0.0;
      spacing_hz = 120.0e3;
      delay_spread_s = 30.0e-9;
      same_beam_users = 0;
      same_beam_apart = 1'b0;
      single_path = 1'b0;
      pair_offset = 0.0;
      dump_prefix = "";
      interferer_qm = 8;
      interferer_level_db = 0.0;
      interferer_user = -1;
      zero_vector = -1;
      doppler_hz = 0.0;
      sets = 1;
      prior_info = 0.5;
      prior_seed = seed ^ 64'ha54f_f53a_5f1d_36f1;
    endfunction

    // Standard deviation of the consistent Gaussian LLR (in nats) whose mutual information with
    // its bit is `info`, by the usual closed-form fit of the J function's inverse.
    static function real inverse_j(real info);
      if (info <= 0.0) return 0.0;
      return $pow(-$ln(1.0 - $pow(info, 1.0 / 1.1064)) / $ln(2.0) / 0.3073, 1.0 / (2.0 * 0.8935));
    endfunction

    // the same fit forward, so that a test can ask for priors of a given standard deviation
    static function real mutual_info(real sigma);
      if (sigma <= 0.0) return 0.0;
      return $pow(1.0 - $pow(2.0, -0.3073 * $pow(sigma, 2.0 * 0.8935)), 1.1064);
    endfunction

    // Variance that the priors of one symbol leave, the bits taken as independent, in unit
    // power: each axis's nested levels and the sign variance 1 - tanh^2 of each bit.
    static function real prior_variance(int qm, const ref byte priors[$], input int first);
      int per_axis = qm / 2;
      real energy;
      real total = 0.0;
      case (qm)
        2: energy = 2.0;
        4: energy = 10.0;
        6: energy = 42.0;
        default: energy = 170.0;
      endcase
      for (int axis = 0; axis < 2; axis++) begin
        real level = 1.0;
        for (int k = per_axis - 1; k >= 0; k--) begin
          real t = $tanh(real'(priors[first+2*k+axis]) / 8.0);
          total += (1.0 - t * t) * level * level;
          if (k > 0) begin
            real next_t = t;
            level = real'(1 << (per_axis - k)) - next_t * level;
          end
        end
      end
      return total / energy;
    endfunction

    // Priors of the transmitted bits from the consistent Gaussian model at prior_info, in the
    // LLR format (1/4 nat, positive for a 0 bit), saturated priors at prior_info = 1, and the
    // prior region of the job: the header with r[u] = 1 / v[u] and one word per user, symbol
    // and group. Bytes the block ignores are filled with noise.
    function void write_priors(lup_job_desc desc, lup_mem_image mem);
      lup_rng gen = new(prior_seed);
      real sigma = inverse_j(prior_info);
      for (int u = 0; u < int'(MaxUsers); u++) begin
        prior[u].delete();
        precision[u] = 0;
      end
      for (int u = 0; u < desc.users; u++) begin
        real variance = 0.0;
        int count = desc.symbols * desc.nsc;
        for (int i = 0; i < count * desc.qm[u]; i++) begin
          real sign = (bits[u][i] != 0) ? -1.0 : 1.0;
          real value;
          if (prior_info >= 1.0) value = sign * 1000.0;
          else value = 4.0 * (sign * sigma * sigma / 2.0 + sigma * gen.gauss());
          value = $floor(value + 0.5);
          if (value > 127.0) value = 127.0;
          if (value < -128.0) value = -128.0;
          prior[u].push_back(byte'($rtoi(value)));
        end
        for (int n = 0; n < count; n++) variance += prior_variance(desc.qm[u], prior[u], n * desc.qm[u]);
        variance /= real'(count);
        if (variance * 65535.0 <= 256.0) precision[u] = 65535;
        else precision[u] = int'($rtoi($floor(256.0 / variance + 0.5)));
        if (precision[u] < 256) precision[u] = 256;
      end

      // header, then the words in the order of the region
      for (int i = 0; i < int'(PriorHeaderSize); i++) mem.write8(desc.prior_base + 64'(i), 0);
      for (int u = 0; u < desc.users; u++)
      mem.write16(desc.prior_base + 64'(2 * u), shortint'(precision[u]));
      for (int s = 0; s < desc.symbols; s++) begin
        for (int g = 0; g < desc.groups(); g++) begin
          for (int u = 0; u < desc.users; u++) begin
            longint unsigned word = desc.prior_word_addr(u, s, g);
            for (int i = 0; i < int'(PriorWordBytes); i++) begin
              int lane = i / desc.qm[u];
              int k = int'(Lanes) * g + lane;
              byte value = byte'(gen.below(256));
              if (lane < int'(Lanes) && k < desc.nsc)
                value = prior[u][(s*desc.nsc+k)*desc.qm[u]+i%desc.qm[u]];
              mem.write8(word + 64'(i), 8'(value));
            end
          end
        end
      end
    endfunction

    // NR constellation point of Q bits, unit average energy (TS 38.211 section 5.1)
    static function void map_symbol(int qm, int unsigned word, output real re, output real im);
      int  axis_bits = qm / 2;
      real level_i = 0.0;
      real level_q = 0.0;
      real norm;
      for (int k = axis_bits - 1; k >= 0; k--) begin
        real sign_i = 1.0 - 2.0 * real'((word >> (2 * k)) & 1);
        real sign_q = 1.0 - 2.0 * real'((word >> (2 * k + 1)) & 1);
        if (k == axis_bits - 1) begin
          level_i = sign_i;
          level_q = sign_q;
        end else begin
          level_i = sign_i * (real'(1 << (axis_bits - 1 - k)) - level_i);
          level_q = sign_q * (real'(1 << (axis_bits - 1 - k)) - level_q);
        end
      end
      case (qm)
        2: norm = $sqrt(2.0);
        4: norm = $sqrt(10.0);
        6: norm = $sqrt(42.0);
        default: norm = $sqrt(170.0);
      endcase
      re = level_i / norm;
      im = level_q / norm;
    endfunction

    static function shortint quantize(real value, ref longint unsigned count);
      real scaled = $floor(value * FullScale + 0.5);
      if (scaled > 32767.0) begin
        count++;
        return 16'sd32767;
      end
      if (scaled < -32768.0) begin
        count++;
        return -16'sd32768;
      end
      return shortint'($rtoi(scaled));
    endfunction

    // paths of one source, users at 0 and interferers from MaxUsers on
    protected function void draw_paths(int source, lup_rng gen);
      real total = 0.0;
      lup_rng motion = new(motion_seed + 64'(source));
      path_doppler[source].delete();
      path_re[source].delete();
      path_im[source].delete();
      path_delay[source].delete();
      path_sine[source].delete();
      steer_re[source].delete();
      steer_im[source].delete();
      path_count[source] = single_path ? 1 : los ? 3 : 6;
      for (int p = 0; p < path_count[source]; p++) begin
        real angle = (2.0 * gen.uniform() - 1.0) * Pi / 3.0;
        real phase = 2.0 * Pi * gen.uniform();
        real power;
        real delay;
        if (single_path) begin
          power = 1.0;
          delay = 0.0;
        end else if (los) begin
          power = (p == 0) ? 1.0 : 0.05 * gen.uniform();
          delay = (p == 0) ? 0.0 : 3.0 * delay_spread_s * gen.uniform();
        end else begin
          delay = 3.0 * delay_spread_s * gen.uniform();
          power = $exp(-delay / delay_spread_s) * (0.5 + gen.uniform());
        end
        path_re[source].push_back($sqrt(power) * $cos(phase));
        path_im[source].push_back($sqrt(power) * $sin(phase));
        path_delay[source].push_back(delay);
        path_sine[source].push_back($sin(angle));
        path_doppler[source].push_back(doppler_hz * $cos(2.0 * Pi * motion.uniform()));
        total += power;
        for (int m = 0; m < int'(Antennas); m++) begin
          steer_re[source].push_back($cos(Pi * real'(m) * $sin(angle)));
          steer_im[source].push_back($sin(Pi * real'(m) * $sin(angle)));
        end
      end
      for (int p = 0; p < path_count[source]; p++) begin
        path_re[source][p] = path_re[source][p] / $sqrt(total);
        path_im[source][p] = path_im[source][p] / $sqrt(total);
      end
    endfunction

    protected function void copy_paths(int to, int from);
      path_count[to] = path_count[from];
      path_re[to] = path_re[from];
      path_im[to] = path_im[from];
      path_delay[to] = path_delay[from];
      path_sine[to] = path_sine[from];
      steer_re[to] = steer_re[from];
      steer_im[to] = steer_im[from];
      path_doppler[to] = path_doppler[from];
    endfunction

    protected function void draw_channels(int users);
      for (int u = 0; u < users; u++) begin
        gain[u] = $pow(10.0, (level_db + gain_spread_db * (2.0 * rng.uniform() - 1.0)) / 20.0) *
            $sqrt(NominalPower);
        draw_paths(u, rng);
      end

      // Users that share the beam of user 0. Apart, they keep Doppler shifts of their own, so
      // that their channels equal user 0's at data symbol 0 alone.
      for (int u = 1; u < users && u <= same_beam_users; u++) begin
        real own_doppler[$] = path_doppler[u];
        copy_paths(u, 0);
        gain[u] = gain[0];
        if (same_beam_apart) path_doppler[u] = own_doppler;
      end

      // user 1's first path turned to pair_offset beside user 0's in sin(angle), with its own
      // phase and Doppler shift
      if (pair_offset != 0.0 && users > 1) begin
        real sine = path_sine[0][0] + pair_offset;
        path_sine[1][0] = sine;
        path_delay[1][0] = path_delay[0][0];
        for (int m = 0; m < int'(Antennas); m++) begin
          steer_re[1][m] = $cos(Pi * real'(m) * sine);
          steer_im[1][m] = $sin(Pi * real'(m) * sine);
        end
        gain[1] = gain[0];
      end
    endfunction

    // Interferers draw from a generator of their own, so that the users' slot is the same
    // with and without them.
    protected function void draw_interferers(int count, int symbols, lup_rng gen);
      for (int j = 0; j < count; j++) begin
        interferer_gain[j] = $pow(10.0, (level_db + interferer_level_db) / 20.0) *
            $sqrt(NominalPower);
        draw_paths(int'(MaxUsers) + j, gen);
        interferer_re[j].delete();
        interferer_im[j].delete();
        for (int n = 0; n < symbols; n++) begin
          real re, im;
          map_symbol(interferer_qm, 32'(gen.below(1 << interferer_qm)), re, im);
          interferer_re[j].push_back(re);
          interferer_im[j].push_back(im);
        end
      end
      if (count > 0 && interferer_user >= 0) begin
        copy_paths(int'(MaxUsers), interferer_user);
        interferer_gain[0] = gain[interferer_user];
      end
    endfunction

    // Unbiased LMMSE SINR of user u at subcarrier k from the true static channels of users 0
    // to users - 1 and a noise variance per antenna: h^H R^-1 h with R the noise and the
    // other users, whose inverse is built one rank-one update at a time.
    function real lmmse_sinr(int u, int users, int k, real noise);
      real g_re[Antennas];
      real g_im[Antennas];
      real w_re[MaxUsers][Antennas];
      real w_im[MaxUsers][Antennas];
      real scale[MaxUsers];
      int count = 0;
      for (int j = 0; j <= users; j++) begin
        int source = (j == users) ? u : j;
        real quad = 0.0;
        if (j == u) continue;
        channel(source, k, 0, g_re, g_im);
        for (int m = 0; m < int'(Antennas); m++) begin
          w_re[count][m] = g_re[m] / noise;
          w_im[count][m] = g_im[m] / noise;
        end
        for (int i = 0; i < count; i++) begin
          real dot_re = 0.0;
          real dot_im = 0.0;
          for (int m = 0; m < int'(Antennas); m++) begin
            dot_re += w_re[i][m] * g_re[m] + w_im[i][m] * g_im[m];
            dot_im += w_re[i][m] * g_im[m] - w_im[i][m] * g_re[m];
          end
          for (int m = 0; m < int'(Antennas); m++) begin
            w_re[count][m] -= scale[i] * (w_re[i][m] * dot_re - w_im[i][m] * dot_im);
            w_im[count][m] -= scale[i] * (w_re[i][m] * dot_im + w_im[i][m] * dot_re);
          end
        end
        for (int m = 0; m < int'(Antennas); m++)
          quad += g_re[m] * w_re[count][m] + g_im[m] * w_im[count][m];
        if (j == users) return quad;
        scale[count] = 1.0 / (1.0 + quad);
        count++;
      end
      return 0.0;
    endfunction

    function real symbol_seconds();
      return SymbolPerUseful / spacing_hz;
    endfunction

    // true channel of source u at subcarrier k in data symbol s
    protected function void channel(int u, int k, int s, ref real h_re[Antennas],
                                    ref real h_im[Antennas]);
      real scale = (u < int'(MaxUsers)) ? gain[u] : interferer_gain[u-int'(MaxUsers)];
      for (int m = 0; m < int'(Antennas); m++) begin
        h_re[m] = 0.0;
        h_im[m] = 0.0;
      end
      for (int p = 0; p < path_count[u]; p++) begin
        real angle = -2.0 * Pi * real'(k) * spacing_hz * path_delay[u][p];
        real rot_re = path_re[u][p] * $cos(angle) - path_im[u][p] * $sin(angle);
        real rot_im = path_re[u][p] * $sin(angle) + path_im[u][p] * $cos(angle);

        // a static path skips the turn, so that its values stay bit for bit
        if (path_doppler[u][p] != 0.0 && s != 0) begin
          real turn = 2.0 * Pi * path_doppler[u][p] * real'(s) * symbol_seconds();
          real turned_re = rot_re * $cos(turn) - rot_im * $sin(turn);
          real turned_im = rot_re * $sin(turn) + rot_im * $cos(turn);
          rot_re = turned_re;
          rot_im = turned_im;
        end
        for (int m = 0; m < int'(Antennas); m++) begin
          int index = p * int'(Antennas) + m;
          h_re[m] += scale * (rot_re * steer_re[u][index] - rot_im * steer_im[u][index]);
          h_im[m] += scale * (rot_re * steer_im[u][index] + rot_im * steer_re[u][index]);
        end
      end
    endfunction

    protected function int open_dump(string name);
      int fd;
      if (dump_prefix == "") return 0;
      fd = $fopen({dump_prefix, name}, "w");
      if (fd == 0) $fatal(1, "plant: cannot open %s%s", dump_prefix, name);
      return fd;
    endfunction

    function void plan_sets(lup_job_desc desc);
      sets = desc.sets();
      for (int d = 0; d < sets; d++) begin
        set_first[d] = desc.set_first_symbol(d);
        set_middle[d] = desc.set_middle_symbol(d);
      end
    endfunction

    // draws one slot for the job and writes its channel estimates and received vectors
    function void build(lup_job_desc desc, lup_mem_image mem);
      real h_re[][MaxUsers][Antennas];
      real h_im[][MaxUsers][Antennas];
      real g_re[][MaxUsers][Antennas];
      real g_im[][MaxUsers][Antennas];
      real one_re[Antennas];
      real one_im[Antennas];
      real est_var;
      int basepoint_of[];
      int fd_meta, fd_true, fd_est, fd_y, fd_x, fd_bits;
      int users = desc.users;
      int interferers = desc.interferers;
      int instants;
      bit moving;
      lup_rng interference_rng;
      lup_rng set_rng;
      lup_rng interference_set_rng;

      saturations = 0;
      noise_var = noiseless ? 0.0 : NominalPower * $pow(10.0, -snr_db / 10.0);
      est_var = perfect_estimate ? 0.0 : NominalPower * $pow(10.0, -est_snr_db / 10.0);
      desc.noise_var = int'($rtoi($floor(noise_var * NoiseLsbInv + 0.5)));
      plan_sets(desc);
      draw_channels(users);
      if (interferers > 0) begin
        interference_rng = new(interference_seed);
        draw_interferers(interferers, desc.symbols * desc.nsc, interference_rng);
      end

      // Sets after the first draw their estimation error from generators of their own, so that
      // the received vectors and the first set's error do not depend on the set count.
      set_rng = new(set_error_seed);
      interference_set_rng = new(set_error_seed ^ interference_seed);

      // a static channel is evaluated once per subcarrier
      moving = doppler_hz != 0.0;
      instants = moving ? desc.symbols : 1;
      h_re = new[instants];
      h_im = new[instants];
      g_re = new[instants];
      g_im = new[instants];

      // basepoint number of every subcarrier, -1 elsewhere
      basepoint_of = new[desc.nsc];
      foreach (basepoint_of[k]) basepoint_of[k] = -1;
      for (int g = 0; g < desc.groups(); g++)
      for (int i = 0; i < desc.group_basepoints(g); i++)
      basepoint_of[g*Lanes+desc.basepoint_lane(i)] = desc.basepoint_index(g, i);

      // user bits and symbols
      for (int u = 0; u < int'(MaxUsers); u++) begin
        bits[u].delete();
        sym_re[u].delete();
        sym_im[u].delete();
      end
      for (int u = 0; u < users; u++) begin
        for (int n = 0; n < desc.symbols * desc.nsc; n++) begin
          real re, im;
          int unsigned word = rng.below(1 << desc.qm[u]);
          for (int q = 0; q < desc.qm[u]; q++) bits[u].push_back(byte'((word >> q) & 1));
          map_symbol(desc.qm[u], word, re, im);
          sym_re[u].push_back(re);
          sym_im[u].push_back(im);
        end
      end

      fd_meta = open_dump("meta.txt");
      fd_true = open_dump("h_true.txt");
      fd_est = open_dump("h_est.txt");
      fd_y = open_dump("y.txt");
      fd_x = open_dump("x.txt");
      fd_bits = open_dump("bits.txt");

      for (int k = 0; k < desc.nsc; k++) begin
        for (int t = 0; t < instants; t++) begin
          for (int u = 0; u < users; u++) begin
            channel(u, k, t, one_re, one_im);
            h_re[t][u] = one_re;
            h_im[t][u] = one_im;
            if (fd_true != 0) begin
              $fwrite(fd_true, "%0d %0d %0d", t, k, u);
              for (int m = 0; m < int'(Antennas); m++)
              $fwrite(fd_true, " %.9e %.9e", h_re[t][u][m], h_im[t][u][m]);
              $fwrite(fd_true, "\n");
            end
          end
          for (int j = 0; j < interferers; j++) begin
            channel(int'(MaxUsers) + j, k, t, one_re, one_im);
            g_re[t][j] = one_re;
            g_im[t][j] = one_im;
            if (fd_true != 0) begin
              $fwrite(fd_true, "%0d %0d %0d", t, k, users + j);
              for (int m = 0; m < int'(Antennas); m++)
              $fwrite(fd_true, " %.9e %.9e", g_re[t][j][m], g_im[t][j][m]);
              $fwrite(fd_true, "\n");
            end
          end
        end

        // estimates at the basepoints only, set d at its middle symbol
        if (basepoint_of[k] >= 0) begin
          for (int d = 0; d < sets; d++) begin
            int t = moving ? set_middle[d] : 0;
            lup_rng user_gen = (d == 0) ? rng : set_rng;
            lup_rng interferer_gen = (d == 0) ? interference_rng : interference_set_rng;
            for (int u = 0; u < users; u++) begin
              longint unsigned addr = desc.h_addr(basepoint_of[k], u, d);
              if (fd_est != 0) $fwrite(fd_est, "%0d %0d %0d", d, basepoint_of[k], u);
              for (int m = 0; m < int'(Antennas); m++) begin
                real sigma = $sqrt(est_var / 2.0);
                shortint re = quantize(h_re[t][u][m] + sigma * user_gen.gauss(), saturations);
                shortint im = quantize(h_im[t][u][m] + sigma * user_gen.gauss(), saturations);
                mem.write_cplx(addr + longint'(4 * m), re, im);
                if (fd_est != 0) $fwrite(fd_est, " %0d %0d", re, im);
              end
              if (fd_est != 0) $fwrite(fd_est, "\n");
            end

            // interference vectors in columns U to C-1, with the users' estimation error
            for (int j = 0; j < interferers; j++) begin
              longint unsigned addr = desc.h_addr(basepoint_of[k], users + j, d);
              if (fd_est != 0) $fwrite(fd_est, "%0d %0d %0d", d, basepoint_of[k], users + j);
              for (int m = 0; m < int'(Antennas); m++) begin
                real sigma = $sqrt(est_var / 2.0);
                shortint re = quantize(g_re[t][j][m] + sigma * interferer_gen.gauss(),
                                       saturations);
                shortint im = quantize(g_im[t][j][m] + sigma * interferer_gen.gauss(),
                                       saturations);
                if (j == zero_vector) begin
                  re = 0;
                  im = 0;
                end
                mem.write_cplx(addr + longint'(4 * m), re, im);
                if (fd_est != 0) $fwrite(fd_est, " %0d %0d", re, im);
              end
              if (fd_est != 0) $fwrite(fd_est, "\n");
            end
          end
        end

        // received vectors, each symbol through the channel of its own time
        for (int s = 0; s < desc.symbols; s++) begin
          longint unsigned addr = desc.y_addr(s, k);
          int n = s * desc.nsc + k;
          int t = moving ? s : 0;
          if (fd_y != 0) $fwrite(fd_y, "%0d %0d", s, k);
          for (int m = 0; m < int'(Antennas); m++) begin
            real sigma = $sqrt(noise_var / 2.0);
            real acc_re = sigma * rng.gauss();
            real acc_im = sigma * rng.gauss();
            shortint re, im;
            for (int u = 0; u < users; u++) begin
              acc_re += h_re[t][u][m] * sym_re[u][n] - h_im[t][u][m] * sym_im[u][n];
              acc_im += h_re[t][u][m] * sym_im[u][n] + h_im[t][u][m] * sym_re[u][n];
            end
            for (int j = 0; j < interferers; j++) begin
              acc_re += g_re[t][j][m] * interferer_re[j][n] - g_im[t][j][m] * interferer_im[j][n];
              acc_im += g_re[t][j][m] * interferer_im[j][n] + g_im[t][j][m] * interferer_re[j][n];
            end
            re = quantize(acc_re, saturations);
            im = quantize(acc_im, saturations);
            mem.write_cplx(addr + longint'(4 * m), re, im);
            if (fd_y != 0) $fwrite(fd_y, " %0d %0d", re, im);
          end
          if (fd_y != 0) $fwrite(fd_y, "\n");
        end
      end

      if (fd_x != 0) begin
        for (int u = 0; u < users; u++) begin
          for (int n = 0; n < desc.symbols * desc.nsc; n++) begin
            $fwrite(fd_x, "%0d %0d %0d %.9e %.9e\n", u, n / desc.nsc, n % desc.nsc, sym_re[u][n],
                    sym_im[u][n]);
            $fwrite(fd_bits, "%0d %0d %0d", u, n / desc.nsc, n % desc.nsc);
            for (int q = 0; q < desc.qm[u]; q++) $fwrite(fd_bits, " %0d", bits[u][n*desc.qm[u]+q]);
            $fwrite(fd_bits, "\n");
          end
        end
      end

      if (fd_meta != 0) begin
        $fwrite(fd_meta, "users %0d\nsymbols %0d\nnsc %0d\nstride %0d\nmode %0d\n", users,
                desc.symbols, desc.nsc, desc.stride, desc.mode);
        $fwrite(fd_meta, "noise_var %.9e\nnoise_var_code %0d\nsnr_db %.3f\n", noise_var,
                desc.noise_var, snr_db);
        $fwrite(fd_meta, "est_var %.9e\nlos %0d\nsaturations %0d\n", est_var, los, saturations);
        for (int u = 0; u < users; u++) $fwrite(fd_meta, "qm%0d %0d\n", u, desc.qm[u]);
        for (int u = 0; u < users; u++) $fwrite(fd_meta, "gain%0d %.9e\n", u, gain[u]);
        $fwrite(fd_meta, "doppler_hz %.6e\nsymbol_s %.9e\nsets %0d\n", doppler_hz,
                symbol_seconds(), sets);
        for (int d = 0; d < sets; d++)
        $fwrite(fd_meta, "set_first%0d %0d\nset_middle%0d %0d\n", d, set_first[d], d,
                set_middle[d]);
        if (interferers > 0) begin
          $fwrite(fd_meta, "interferers %0d\ninterferer_qm %0d\ninterferer_level_db %.3f\n",
                  interferers, interferer_qm, interferer_level_db);
          for (int j = 0; j < interferers; j++)
          $fwrite(fd_meta, "interferer_gain%0d %.9e\n", j, interferer_gain[j]);
        end
      end
      if (fd_meta != 0) $fclose(fd_meta);
      if (fd_true != 0) $fclose(fd_true);
      if (fd_est != 0) $fclose(fd_est);
      if (fd_y != 0) $fclose(fd_y);
      if (fd_x != 0) $fclose(fd_x);
      if (fd_bits != 0) $fclose(fd_bits);
    endfunction
  endclass

endpackage
