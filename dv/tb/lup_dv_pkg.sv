`ifndef LUP_USERS
`define LUP_USERS 8
`endif

package lup_dv_pkg;

  localparam int unsigned PageBits = 12;
  localparam int unsigned PageBytes = 1 << PageBits;
  localparam int unsigned MaxUsers = `LUP_USERS;
  localparam int unsigned DescBytes = (MaxUsers > 8) ? 256 : 128;
  localparam int unsigned QmWordUsers = 8;
  localparam int unsigned Lanes = 16;
  localparam int unsigned Antennas = 64;
  localparam int unsigned VectorBytes = Antennas * 4;
  localparam int unsigned JobSymbols = 13;
  localparam int unsigned SetStartsOffset = 'h38;
  localparam int unsigned SetStartsReserved = 'he001;
  localparam int unsigned OptionsOffset = 'h07;
  localparam int unsigned OptionSoftInput = 'h01;
  localparam int unsigned PriorBaseOffset = 'h3a;
  localparam int unsigned PriorHeaderBytes = 128;
  localparam int unsigned PriorWordBytes = 128;

  // one 4 KB page of the sparse image
  class lup_mem_page;
    byte unsigned data [PageBytes];
    bit           valid[PageBytes];
  endclass

  // sparse byte memory shared by the AXI model, the plant and the reference model
  class lup_mem_image;
    protected lup_mem_page pages[longint unsigned];

    function void clear();
      pages.delete();
    endfunction

    protected function lup_mem_page find_page(longint unsigned addr);
      longint unsigned key = addr >> PageBits;
      if (pages.exists(key)) return pages[key];
      return null;
    endfunction

    protected function lup_mem_page make_page(longint unsigned addr);
      longint unsigned key = addr >> PageBits;
      if (!pages.exists(key)) pages[key] = new();
      return pages[key];
    endfunction

    function byte unsigned read8(longint unsigned addr);
      lup_mem_page page = find_page(addr);
      if (page == null) return 8'h00;
      return page.data[int'(addr%longint'(PageBytes))];
    endfunction

    function void write8(longint unsigned addr, byte unsigned data);
      lup_mem_page page = make_page(addr);
      page.data[int'(addr%longint'(PageBytes))]  = data;
      page.valid[int'(addr%longint'(PageBytes))] = 1'b1;
    endfunction

    function bit written(longint unsigned addr);
      lup_mem_page page = find_page(addr);
      if (page == null) return 1'b0;
      return page.valid[int'(addr%longint'(PageBytes))];
    endfunction

    // little-endian multi-byte access
    function shortint read16(longint unsigned addr);
      return shortint'({read8(addr + 1), read8(addr)});
    endfunction

    function void write16(longint unsigned addr, shortint data);
      write8(addr, data[7:0]);
      write8(addr + 1, data[15:8]);
    endfunction

    // little-endian words of up to eight bytes
    function longint unsigned read_word(longint unsigned addr, int bytes);
      longint unsigned value = 0;
      for (int i = bytes - 1; i >= 0; i--) value = (value << 8) | 64'(read8(addr + longint'(i)));
      return value;
    endfunction

    function void write_word(longint unsigned addr, longint unsigned data, int bytes);
      for (int i = 0; i < bytes; i++) write8(addr + longint'(i), 8'(data >> (8 * i)));
    endfunction

    function int unsigned read32(longint unsigned addr);
      return 32'(read_word(addr, 4));
    endfunction

    function void write32(longint unsigned addr, int unsigned data);
      write_word(addr, data, 4);
    endfunction

    function longint unsigned read64(longint unsigned addr);
      return read_word(addr, 8);
    endfunction

    function void write64(longint unsigned addr, longint unsigned data);
      write_word(addr, data, 8);
    endfunction

    // complex sample: I at addr, Q at addr + 2
    function void read_cplx(longint unsigned addr, output shortint re, output shortint im);
      re = read16(addr);
      im = read16(addr + 2);
    endfunction

    function void write_cplx(longint unsigned addr, shortint re, shortint im);
      write16(addr, re);
      write16(addr + 2, im);
    endfunction

    // number of written bytes in [addr, addr + len)
    function longint unsigned count_written(longint unsigned addr, longint unsigned len);
      longint unsigned count = 0;
      for (longint unsigned a = addr; a < addr + len; a++) count += written(a);
      return count;
    endfunction
  endclass

  // one job descriptor
  class lup_job_desc;
    int              users;
    int              interferers;
    int              symbols;
    int              stride;
    int              mode;
    int              nsc;
    int unsigned     noise_var;
    int unsigned     thr_data;
    int unsigned     thr_matrix;
    longint unsigned h_base;
    longint unsigned y_base;
    longint unsigned y_pitch;
    longint unsigned cookie;
    int unsigned     set_starts;
    int unsigned     options;
    longint unsigned prior_base;
    int              qm          [MaxUsers];
    longint unsigned llr_base    [MaxUsers];

    function new();
      users = 1;
      interferers = 0;
      symbols = 1;
      stride = 5;
      mode = 0;
      nsc = 12;
      noise_var = 0;
      thr_data = 0;
      thr_matrix = 0;
      h_base = 0;
      y_base = 0;
      y_pitch = 0;
      cookie = 0;
      set_starts = 0;
      options = 0;
      prior_base = 0;
      foreach (qm[u]) qm[u] = 0;
      foreach (llr_base[u]) llr_base[u] = 0;
    endfunction

    protected byte unsigned raw[DescBytes];

    protected function void put(int offset, int nbytes, longint unsigned value);
      for (int i = 0; i < nbytes; i++) raw[offset+i] = 8'(value >> (8 * i));
    endfunction

    protected function longint unsigned get(int offset, int nbytes);
      longint unsigned value = 0;
      for (int i = nbytes - 1; i >= 0; i--) value = (value << 8) | 64'(raw[offset+i]);
      return value;
    endfunction

    function void pack(output byte unsigned b[DescBytes]);
      foreach (raw[i]) raw[i] = 8'h00;
      put('h00, 1, longint'(users));
      put('h01, 1, longint'(symbols));
      put('h02, 1, longint'(stride));
      put('h03, 1, longint'(mode));
      put('h04, 2, longint'(nsc));
      put('h06, 1, longint'(interferers));
      put(OptionsOffset, 1, longint'(options));
      put('h08, 4, longint'(noise_var));
      put('h0c, 2, longint'(thr_data));
      put('h0e, 2, longint'(thr_matrix));
      put('h10, 8, h_base);
      put('h18, 8, y_base);
      put('h20, 8, y_pitch);
      put('h28, 8, cookie);
      // eight users a word, the second word (users 8 to 15) at 0x34
      for (int word = 0; word * QmWordUsers < MaxUsers; word++) begin
        longint unsigned qm_word = 0;
        for (int i = 0; i < QmWordUsers; i++)
        qm_word |= (longint'(qm[word*QmWordUsers+i]) & 64'hf) << (4 * i);
        put('h30 + 4 * word, 4, qm_word);
      end
      put(SetStartsOffset, 2, longint'(set_starts));
      put(PriorBaseOffset, 6, prior_base);
      for (int u = 0; u < MaxUsers; u++) put('h40 + 8 * u, 8, llr_base[u]);
      b = raw;
    endfunction

    function void unpack(input byte unsigned b[DescBytes]);
      raw = b;
      users = int'(get('h00, 1));
      symbols = int'(get('h01, 1));
      stride = int'(get('h02, 1));
      mode = int'(get('h03, 1));
      nsc = int'(get('h04, 2));
      interferers = int'(get('h06, 1));
      options = int'(get(OptionsOffset, 1));
      noise_var = int'(get('h08, 4));
      thr_data = int'(get('h0c, 2));
      thr_matrix = int'(get('h0e, 2));
      h_base = get('h10, 8);
      y_base = get('h18, 8);
      y_pitch = get('h20, 8);
      cookie = get('h28, 8);
      for (int u = 0; u < MaxUsers; u++)
      qm[u] = int'((get('h30 + 4 * (u / QmWordUsers), 4) >> (4 * (u % QmWordUsers))) & 'hf);
      set_starts = int'(get(SetStartsOffset, 2));
      prior_base = get(PriorBaseOffset, 6);
      for (int u = 0; u < MaxUsers; u++) llr_base[u] = get('h40 + 8 * u, 8);
    endfunction

    function void write_to(lup_mem_image mem, longint unsigned addr);
      byte unsigned b[DescBytes];
      pack(b);
      foreach (b[i]) mem.write8(addr + longint'(i), b[i]);
    endfunction

    function void read_from(lup_mem_image mem, longint unsigned addr);
      byte unsigned b[DescBytes];
      foreach (b[i]) b[i] = mem.read8(addr + longint'(i));
      unpack(b);
    endfunction

    // group and basepoint geometry
    function int groups();
      return (nsc + Lanes - 1) / Lanes;
    endfunction

    function int group_lanes(int g);
      int rest = nsc - Lanes * g;
      return (rest < int'(Lanes)) ? rest : int'(Lanes);
    endfunction

    // basepoint lanes of a group: 0, 5, 10, 15 or 0, 15, those below the valid lane count
    function int group_basepoints(int g);
      int count = 0;
      for (int lane = 0; lane < int'(Lanes); lane += stride) if (lane < group_lanes(g)) count++;
      return count;
    endfunction

    function int basepoint_lane(int i);
      return i * stride;
    endfunction

    // global basepoint number of basepoint i of group g, in frequency order
    function int basepoint_index(int g, int i);
      int p = 0;
      for (int h = 0; h < g; h++) p += group_basepoints(h);
      return p + i;
    endfunction

    function int basepoints();
      return basepoint_index(groups(), 0);
    endfunction

    // matrix columns: the users, then the interference vectors
    function int columns();
      return users + interferers;
    endfunction

    // Channel sets. Only the starts below S count, so that a field with reserved bits or a
    // start at or above S still gives the set count that the h_base region check uses.
    function bit set_starts_at(int s);
      return s >= 1 && s < symbols && s < int'(JobSymbols) && set_starts[s];
    endfunction

    function int sets();
      int count = 1;
      for (int s = 1; s < int'(JobSymbols); s++) if (set_starts_at(s)) count++;
      return count;
    endfunction

    function int set_first_symbol(int d);
      int set = 0;
      if (d == 0) return 0;
      for (int s = 1; s < symbols; s++) begin
        if (set_starts_at(s)) set++;
        if (set == d) return s;
      end
      return symbols;
    endfunction

    function int set_symbols(int d);
      return set_first_symbol(d + 1) - set_first_symbol(d);
    endfunction

    // the symbol whose channel a set's estimates stand for, the lower middle one for an even count
    function int set_middle_symbol(int d);
      return set_first_symbol(d) + (set_symbols(d) - 1) / 2;
    endfunction

    function int symbol_set(int s);
      int set = 0;
      for (int i = 1; i <= s; i++) if (set_starts_at(i)) set++;
      return set;
    endfunction

    // memory addresses; column c of basepoint p in channel set `set`, an interference vector
    // for c >= users
    function longint unsigned h_addr(int p, int c, int set = 0);
      longint unsigned index = longint'(p);
      if (set != 0) index += longint'(set) * longint'(basepoints());
      return h_base + (index * longint'(columns()) + longint'(c)) * longint'(VectorBytes);
    endfunction

    // bytes of the matrix region, every column of every basepoint of every set
    function longint unsigned h_bytes();
      return longint'(sets()) * longint'(basepoints()) * longint'(columns()) * longint'(VectorBytes);
    endfunction

    function longint unsigned y_addr(int s, int k);
      return y_base + longint'(s) * y_pitch + longint'(k) * longint'(VectorBytes);
    endfunction

    function longint unsigned llr_addr(int u, int s, int k, int q);
      return llr_base[u] + (longint'(s) * longint'(nsc) + longint'(k)) * longint'(qm[u]) + longint'(q);
    endfunction

    function longint unsigned llr_bytes(int u);
      return longint'(symbols) * longint'(nsc) * longint'(qm[u]);
    endfunction

    // soft input: the header at prior_base, then one word of each user for every symbol and group
    function bit soft_input();
      return (options & OptionSoftInput) != 0;
    endfunction

    function longint unsigned prior_word_addr(int u, int s, int g);
      longint unsigned index = (longint'(s) * longint'(groups()) + longint'(g)) * longint'(users) +
          longint'(u);
      return prior_base + PriorHeaderBytes + index * PriorWordBytes;
    endfunction

    // prior of bit q of user u at symbol s, subcarrier k
    function longint unsigned prior_addr(int u, int s, int k, int q);
      return prior_word_addr(u, s, k / Lanes) + longint'((k % Lanes) * qm[u] + q);
    endfunction

    function longint unsigned prior_bytes();
      return PriorHeaderBytes +
          longint'(symbols) * longint'(groups()) * longint'(users) * PriorWordBytes;
    endfunction

    function string sprint();
      string text;
      text = $sformatf(
          "users %0d symbols %0d stride %0d mode %0d nsc %0d noise 0x%08x",
          users,
          symbols,
          stride,
          mode,
          nsc,
          noise_var
      );
      text = {text, $sformatf(" thr %0d/%0d cookie 0x%016x", thr_data, thr_matrix, cookie)};
      if (interferers != 0) text = {text, $sformatf(" interferers %0d", interferers)};
      if (set_starts != 0) text = {text, $sformatf(" set starts 0x%04x", set_starts)};
      if (options != 0 || prior_base != 0)
        text = {text, $sformatf(" options 0x%02x prior_base 0x%012x", options, prior_base)};
      for (int u = 0; u < users; u++)
      text = {text, $sformatf("\n  user %0d qm %0d llr_base 0x%012x", u, qm[u], llr_base[u])};
      return text;
    endfunction
  endclass

endpackage
