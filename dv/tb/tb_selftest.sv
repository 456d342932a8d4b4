module tb_selftest;

  import lup_pkg::*;
  import lup_dv_pkg::*;
  import lup_tb_pkg::*;
  import lup_model_pkg::*;
  import lup_sb_pkg::*;

  localparam int unsigned ClockHalf = 1;
  localparam longint unsigned DataBase = 64'h0000_1234_0000;
  localparam longint unsigned LlrBase = 64'h0000_2000_0000;
  localparam longint unsigned CqBase = 64'h0000_3000_0000;
  localparam longint unsigned JobBase = 64'h0000_5000_0000;
  localparam int unsigned TimeoutCycles = 200000;

  logic clk;
  logic rst_n;
  axi_rd_req_t rd_req;
  axi_rd_rsp_t rd_rsp;
  axi_wr_req_t wr_req;
  axi_wr_rsp_t wr_rsp;

  lup_axi_mem_cfg cfg;
  int checks;
  int failures;
  longint unsigned cycle;

  initial clk = 1'b0;
  always #(ClockHalf) clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  lup_axi_mem u_mem (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .rd_req_i(rd_req),
    .rd_rsp_o(rd_rsp),
    .wr_req_i(wr_req),
    .wr_rsp_o(wr_rsp)
  );

  function automatic void expect_true(bit condition, string text);
    checks++;
    if (!condition) begin
      failures++;
      $error("selftest: %s", text);
    end
  endfunction

  // manager side, one burst at a time; responses are sampled at the falling edge, where
  // every simulator shows the same values
  task automatic read_burst(input longint unsigned addr, input int len,
                            output logic [RdDataWidth-1:0] data[$], output logic [1:0] resp,
                            output longint unsigned latency);
    longint unsigned start;
    data.delete();
    resp = RespOkay;
    @(posedge clk);
    rd_req.ar <= '0;
    rd_req.ar.addr <= addr_t'(addr);
    rd_req.ar.len <= 8'(len);
    rd_req.ar.size <= 3'd7;
    rd_req.ar.burst <= BurstIncr;
    rd_req.ar_valid <= 1'b1;
    do @(negedge clk); while (!rd_rsp.ar_ready);
    @(posedge clk);
    start = cycle;
    rd_req.ar_valid <= 1'b0;
    latency = 0;
    forever begin
      @(negedge clk);
      if (rd_rsp.r_valid) begin
        if (data.size() == 0) latency = cycle - start;
        data.push_back(rd_rsp.r.data);
        if (rd_rsp.r.resp != RespOkay) resp = rd_rsp.r.resp;
        if (rd_rsp.r.last) break;
      end
    end
  endtask

  task automatic send_aw(input longint unsigned addr, input int len);
    @(posedge clk);
    wr_req.aw <= '0;
    wr_req.aw.addr <= addr_t'(addr);
    wr_req.aw.len <= 8'(len);
    wr_req.aw.size <= 3'd5;
    wr_req.aw.burst <= BurstIncr;
    wr_req.aw_valid <= 1'b1;
    do @(negedge clk); while (!wr_rsp.aw_ready);
    @(posedge clk);
    wr_req.aw_valid <= 1'b0;
  endtask

  task automatic write_burst(input longint unsigned addr, input int len,
                             input logic [WrDataWidth-1:0] data[$],
                             input logic [WrDataWidth/8-1:0] strb[$], input bit w_first,
                             input bit bad_last, output logic [1:0] resp);
    if (!w_first) send_aw(addr, len);
    // one assignment per beat, because two assignments to one struct in one time step are
    // ordered differently by different simulators
    @(posedge clk);
    for (int i = 0; i <= len; i++) begin
      wr_req.w.data  <= data[i];
      wr_req.w.strb  <= strb[i];
      wr_req.w.last  <= (i == len) ^ bad_last;
      wr_req.w_valid <= 1'b1;
      do @(negedge clk); while (!wr_rsp.w_ready);
      @(posedge clk);
    end
    wr_req.w_valid <= 1'b0;
    if (w_first) send_aw(addr, len);
    do @(negedge clk); while (!wr_rsp.b_valid);
    resp = wr_rsp.b.resp;
    @(posedge clk);
  endtask

  task automatic test_reads();
    logic [RdDataWidth-1:0] data[$];
    logic [1:0] resp;
    longint unsigned latency;
    int mismatches = 0;
    for (int i = 0; i < 16 * 128; i++) cfg.mem.write8(DataBase + 64'(i), 8'(i * 7 + 3));
    read_burst(DataBase, 15, data, resp, latency);
    expect_true(data.size() == 16, $sformatf("read burst returned %0d beats", data.size()));
    expect_true(resp == RespOkay, "read burst got an error response");
    expect_true(latency >= 200, $sformatf("read latency %0d below 200", latency));
    foreach (data[b])
      for (int i = 0; i < 128; i++) if (data[b][8*i+:8] != 8'((b * 128 + i) * 7 + 3)) mismatches++;
    expect_true(mismatches == 0, $sformatf("%0d read bytes differ from the image", mismatches));

    // error by address range
    cfg.add_error_range(1'b0, DataBase + 4096 + 256, 128);
    read_burst(DataBase + 4096, 3, data, resp, latency);
    expect_true(resp == RespSlverr, "read of an error range answered OKAY");
    cfg.error_ranges.delete();

    // error by count
    cfg.read_error_countdown = 1;
    read_burst(DataBase, 0, data, resp, latency);
    expect_true(resp == RespOkay, "first burst after a countdown of 1 failed");
    read_burst(DataBase, 0, data, resp, latency);
    expect_true(resp == RespSlverr, "second burst after a countdown of 1 answered OKAY");
    read_burst(DataBase, 0, data, resp, latency);
    expect_true(resp == RespOkay, "countdown error repeated");
  endtask

  task automatic test_writes();
    logic [WrDataWidth-1:0] data[$];
    logic [WrDataWidth/8-1:0] strb[$];
    logic [1:0] resp;
    int errors_before;
    lup_shadow_region region;

    // unaligned region written by two partial bursts
    region = cfg.shadow.add(0, "llr0", LlrBase + 5, 100);
    for (int b = 0; b < 4; b++) begin
      logic [  WrDataWidth-1:0] beat;
      logic [WrDataWidth/8-1:0] mask = '0;
      for (int i = 0; i < 32; i++) begin
        longint unsigned addr = LlrBase + 64'(32 * b + i);
        beat[8*i+:8] = 8'(addr ^ 8'h5a);
        mask[i] = (addr >= LlrBase + 5 && addr < LlrBase + 105);
      end
      data.push_back(beat);
      strb.push_back(mask);
    end
    write_burst(LlrBase, 1, data[0:1], strb[0:1], 1'b0, 1'b0, resp);
    expect_true(resp == RespOkay, "write burst got an error response");
    write_burst(LlrBase + 64, 1, data[2:3], strb[2:3], 1'b1, 1'b0, resp);
    expect_true(region.unwritten() == 0, $sformatf("%0d region bytes unwritten", region.unwritten()
                ));
    expect_true(cfg.mem.read8(LlrBase + 5) == 8'((LlrBase + 5) ^ 8'h5a), "first byte not written");
    expect_true(!cfg.mem.written(LlrBase + 4), "byte before the region written");
    expect_true(!cfg.mem.written(LlrBase + 105), "byte after the region written");
    expect_true(cfg.report.errors == 0, "clean writes reported an error");

    // the checks must fire on bad traffic
    cfg.report.expect_errors = 1'b1;
    errors_before = cfg.report.errors;
    write_burst(LlrBase, 0, data[0:0], strb[0:0], 1'b0, 1'b0, resp);
    expect_true(cfg.report.errors > errors_before, "double write not reported");

    errors_before = cfg.report.errors;
    strb[0] = '1;
    write_burst(LlrBase + 4096, 0, data[0:0], strb[0:0], 1'b0, 1'b0, resp);
    expect_true(cfg.report.errors > errors_before, "write outside the regions not reported");

    errors_before = cfg.report.errors;
    cfg.shadow.enabled = 1'b0;
    write_burst(LlrBase + 4096 - 32, 1, data[0:1], strb[0:1], 1'b0, 1'b0, resp);
    expect_true(cfg.report.errors > errors_before, "burst across 4 KB not reported");

    errors_before = cfg.report.errors;
    write_burst(LlrBase + 8192, 1, data[0:1], strb[0:1], 1'b0, 1'b1, resp);
    @(posedge clk);
    write_burst(LlrBase + 8192, 0, data[0:0], strb[0:0], 1'b0, 1'b0, resp);
    expect_true(cfg.report.errors > errors_before, "wrong W last not reported");

    cfg.add_error_range(1'b1, LlrBase + 12288, 32);
    write_burst(LlrBase + 12288, 0, data[0:0], strb[0:0], 1'b0, 1'b0, resp);
    expect_true(resp == RespSlverr, "write to an error range answered OKAY");
    cfg.error_ranges.delete();

    // the bad bursts leave a stray W beat behind, which only a reset clears
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    cfg.shadow.enabled = 1'b1;
    cfg.report.expect_errors = 1'b0;
    cfg.report.clear();
  endtask

  // error ranges against the strobed bytes of a write
  task automatic test_write_strobes();
    logic [WrDataWidth-1:0] data[$];
    logic [WrDataWidth/8-1:0] strb[$];
    logic [1:0] resp;
    for (int b = 0; b < 2; b++) begin
      logic [WrDataWidth-1:0] beat;
      for (int i = 0; i < WrDataWidth / 8; i++) beat[8*i+:8] = 8'(b * 64 + i + 1);
      data.push_back(beat);
      strb.push_back('1);
    end
    cfg.shadow.enabled = 1'b0;

    cfg.add_error_range(1'b1, LlrBase + 16384 + 16, 16);
    strb[0] = '0;
    strb[0][15:0] = '1;
    write_burst(LlrBase + 16384, 0, data[0:0], strb[0:0], 1'b0, 1'b0, resp);
    expect_true(resp == RespOkay, "write beside an error range in its beat answered an error");
    expect_true(cfg.mem.written(LlrBase + 16384 + 15), "write beside an error range dropped");
    cfg.error_ranges.delete();

    cfg.add_error_range(1'b1, LlrBase + 20480 + 16, 16);
    strb[0][16] = 1'b1;
    write_burst(LlrBase + 20480, 0, data[0:0], strb[0:0], 1'b0, 1'b0, resp);
    expect_true(resp == RespSlverr, "strobed byte of an error range answered OKAY");
    expect_true(!cfg.mem.written(LlrBase + 20480), "burst with an error response written");
    cfg.error_ranges.delete();

    cfg.add_error_range(1'b1, LlrBase + 24576 + 4, 1);
    strb[0] = '1;
    strb[1] = '1;
    write_burst(LlrBase + 24576, 1, data[0:1], strb[0:1], 1'b0, 1'b0, resp);
    expect_true(resp == RespSlverr, "two-beat burst over an error range answered OKAY");
    expect_true(!cfg.mem.written(LlrBase + 24576 + 32), "beat after an error range written");
    cfg.error_ranges.delete();

    cfg.shadow.enabled = 1'b1;
  endtask

  task automatic test_descriptor();
    lup_job_desc desc = new();
    lup_job_desc copy = new();
    byte unsigned raw[128];
    desc.users = 7;
    desc.symbols = 13;
    desc.stride = 15;
    desc.mode = 1;
    desc.nsc = 3300;
    desc.noise_var = 32'hdead_beef;
    desc.thr_data = 32'h1234;
    desc.thr_matrix = 32'hfedc;
    desc.h_base = 64'h0000_ffff_ff80;
    desc.y_base = 64'h0000_8000_0000;
    desc.y_pitch = 64'h0000_0000_ce80;
    desc.cookie = 64'h0123_4567_89ab_cdef;
    for (int u = 0; u < 7; u++) desc.qm[u] = 2 + 2 * (u % 4);
    for (int u = 0; u < 8; u++) desc.llr_base[u] = 64'h0000_1000_0001 + 64'(u * 4099);
    desc.pack(raw);
    expect_true(raw[0] == 7 && raw[1] == 13 && raw[2] == 15 && raw[3] == 1, "descriptor bytes 0-3");
    expect_true(raw['h04] == 8'he4 && raw['h05] == 8'h0c, "descriptor subcarriers");
    expect_true(raw['h08] == 8'hef && raw['h0b] == 8'hde, "descriptor noise variance");
    expect_true(raw['h30] == 8'h42 && raw['h33] == 8'h06, "descriptor bits per symbol");
    expect_true(raw['h40] == 8'h01 && raw['h43] == 8'h10, "descriptor llr base");
    copy.unpack(raw);
    expect_true(copy.sprint() == desc.sprint() && copy.llr_base[7] == desc.llr_base[7],
                "descriptor unpack differs");

    // basepoint geometry of the interface specification
    desc.nsc = 60;
    desc.stride = 5;
    expect_true(desc.groups() == 4 && desc.group_lanes(3) == 12, "groups of 60 subcarriers");
    expect_true(desc.basepoints() == 15, $sformatf("stride 5 basepoints %0d", desc.basepoints()));
    desc.stride = 15;
    expect_true(desc.basepoints() == 7, $sformatf("stride 15 basepoints %0d", desc.basepoints()));
    desc.nsc = 48;
    expect_true(desc.basepoints() == 6, "stride 15, full last group");
  endtask

  task automatic test_plant();
    lup_job_desc desc = new();
    lup_plant plant = new(64'd7);
    real power = 0.0;
    real symbol_power = 0.0;
    int count = 0;
    string prefix;
    desc.users = 8;
    desc.symbols = 2;
    desc.stride = 5;
    desc.nsc = 60;
    desc.h_base = 64'h0001_0000_0000;
    desc.y_base = 64'h0002_0000_0000;
    desc.y_pitch = 64'h0000_0001_0000;
    for (int u = 0; u < 8; u++) desc.qm[u] = 2 * (1 + u % 4);
    if (!$value$plusargs("dump=%s", prefix)) prefix = "";
    plant.dump_prefix = prefix;
    plant.build(desc, cfg.mem);

    for (int p = 0; p < desc.basepoints(); p++) begin
      for (int u = 0; u < desc.users; u++) begin
        for (int m = 0; m < 64; m++) begin
          shortint re, im;
          cfg.mem.read_cplx(desc.h_addr(p, u) + longint'(4 * m), re, im);
          power += (real'(re) ** 2 + real'(im) ** 2) / (32768.0 * 32768.0);
          count++;
        end
      end
    end
    power = power / real'(count);
    $display("selftest: channel estimate entry power %.3e, nominal %.3e", power, 1.0 / 4096.0);
    expect_true(power > 0.5 / 4096.0 && power < 2.0 / 4096.0, "channel estimate power off nominal");
    expect_true(cfg.mem.written(desc.y_addr(1, 59) + 255), "last received byte not written");
    expect_true(!cfg.mem.written(desc.y_addr(1, 60)), "received vector past the job written");
    expect_true(!cfg.mem.written(desc.h_addr(desc.basepoints(), 0)), "estimate past the job");
    expect_true(plant.saturations == 0, "plant saturated at nominal level");
    expect_true(desc.noise_var == int'($rtoi($floor(plant.noise_var * 1073741824.0 + 0.5))),
                "noise variance code");
    for (int u = 0; u < desc.users; u++)
      for (int n = 0; n < plant.sym_re[u].size(); n++)
        symbol_power += plant.sym_re[u][n] ** 2 + plant.sym_im[u][n] ** 2;
    symbol_power = symbol_power / real'(desc.users * desc.symbols * desc.nsc);
    expect_true(symbol_power > 0.8 && symbol_power < 1.2, $sformatf(
                "symbol energy %.3f", symbol_power));
  endtask

  task automatic test_mapping();
    real re, im;

    // corner points of each constellation, TS 38.211 section 5.1
    lup_plant::map_symbol(2, 0, re, im);
    expect_true(re > 0.7 && re < 0.71 && im > 0.7, "QPSK 00");
    lup_plant::map_symbol(4, 32'b0001, re, im);
    expect_true(re < -0.3 && re > -0.33 && im > 0.3, "16-QAM 1000 maps to (-1 + j) / sqrt(10)");
    lup_plant::map_symbol(4, 32'b0100, re, im);
    expect_true(re > 0.9 && re < 0.96 && im > 0.3 && im < 0.33, "16-QAM 0010 maps to (3 + j)");
    lup_plant::map_symbol(8, 32'b0101_0100, re, im);
    expect_true(re > 1.150 && re < 1.151, "256-QAM b2 b4 b6 set maps I to 15 / sqrt(170)");
  endtask

  // stands in for the block: writes bytes through the write port, one beat per burst
  task automatic write_bytes(input longint unsigned addr, input byte unsigned bytes[$]);
    longint unsigned first = addr & ~longint'(31);
    longint unsigned last = (addr + longint'(bytes.size()) + 31) & ~longint'(31);
    logic [1:0] resp;
    for (longint unsigned beat_addr = first; beat_addr < last; beat_addr += 32) begin
      logic [  WrDataWidth-1:0] data [$];
      logic [WrDataWidth/8-1:0] strb [$];
      logic [  WrDataWidth-1:0] beat;
      logic [WrDataWidth/8-1:0] mask;
      data.delete();
      strb.delete();
      beat = '0;
      mask = '0;
      for (int i = 0; i < 32; i++) begin
        longint offset = longint'(beat_addr + 64'(i)) - longint'(addr);
        if (offset >= 0 && offset < longint'(bytes.size())) begin
          byte unsigned value;
          value = bytes[offset];
          beat[8*i+:8] = value;
          mask[i] = 1'b1;
        end
      end
      data.push_back(beat);
      strb.push_back(mask);
      write_burst(beat_addr, 0, data, strb, 1'b0, 1'b0, resp);
    end
  endtask

  // one job through the scoreboard, with the block's writes played back from the model
  task automatic play_job(input lup_scoreboard sb, input int number, input bit corrupt);
    lup_job_desc desc = new();
    lup_plant plant = new(64'(11 + number));
    lup_sb_job job;
    byte unsigned entry[$];
    desc.users = 3;
    desc.symbols = 2;
    desc.stride = 15;
    desc.nsc = 36;
    desc.qm[0] = 2;
    desc.qm[1] = 4;
    desc.qm[2] = 8;
    desc.h_base = JobBase + 64'(number) * 64'h0100_0000;
    desc.y_base = desc.h_base + 64'h0010_0000;
    desc.y_pitch = 64'h0000_4000;
    desc.cookie = 64'hc0de_0000_0000_0000 + 64'(number);
    for (int u = 0; u < 3; u++) desc.llr_base[u] = desc.h_base + 64'h0080_0000 + 64'(u * 1001);
    plant.build(desc, cfg.mem);
    job = sb.expect_job(desc, 5 + number);
    sb.attach_bits(job, plant);

    for (int u = 0; u < 3; u++) begin
      byte unsigned bytes[$];
      bytes.delete();
      foreach (job.result.llr[u][i]) bytes.push_back(byte'(job.result.llr[u][i]));
      if (corrupt && u == 1) bytes[17] = bytes[17] ^ 8'h40;
      write_bytes(desc.llr_base[u], bytes);
    end

    for (int i = 0; i < 8; i++) entry.push_back(8'(desc.cookie >> (8 * i)));
    entry.push_back(8'h00);
    entry.push_back(8'h00);
    entry.push_back(8'(5 + number));
    entry.push_back(8'h00);
    for (int i = 0; i < 4; i++) entry.push_back(8'(job.result.saturations >> (8 * i)));
    for (int i = 0; i < 4; i++) entry.push_back(8'(job.result.floors >> (8 * i)));
    for (int i = 0; i < 4; i++) entry.push_back(8'((job.result.gated + 64'(corrupt)) >> (8 * i)));
    for (int i = 0; i < 4; i++) entry.push_back(8'(number >> (8 * i)));
    for (int i = 0; i < 4; i++) entry.push_back(8'h00);
    write_bytes(CqBase + 64'(32 * number), entry);
    void'(sb.check_completion(number));
  endtask

  task automatic test_scoreboard();
    lup_scoreboard sb = new(cfg, 1'b0);
    int errors_before;
    sb.cq_base  = CqBase;
    sb.cq_first = 0;
    play_job(sb, 0, 1'b0);
    expect_true(cfg.report.errors == 0, "scoreboard flagged a correct job");
    expect_true(sb.jobs_checked == 1 && sb.llr_bytes_checked == 2 * 36 * 14, $sformatf(
                "scoreboard checked %0d jobs and %0d bytes", sb.jobs_checked, sb.llr_bytes_checked
                ));

    // a flipped LLR bit and a wrong counter must both be caught
    cfg.report.expect_errors = 1'b1;
    errors_before = cfg.report.errors;
    play_job(sb, 1, 1'b1);
    expect_true(cfg.report.errors >= errors_before + 2, $sformatf(
                "scoreboard found %0d errors in a corrupted job", cfg.report.errors - errors_before
                ));
    foreach (cfg.report.messages[i])
      $display("selftest: expected report: %s", cfg.report.messages[i]);
    cfg.report.expect_errors = 1'b0;
    cfg.report.clear();
  endtask

  initial begin
    rd_req = '0;
    wr_req = '0;
    rst_n = 1'b0;
    checks = 0;
    failures = 0;
    cycle = 0;
    cfg = new(64'd1);
    u_mem.cfg = cfg;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    rd_req.r_ready <= 1'b1;
    wr_req.b_ready <= 1'b1;

    test_descriptor();
    test_mapping();
    test_reads();
    test_writes();
    test_write_strobes();
    test_plant();
    test_scoreboard();

    $display("selftest: %0d checks, %0d failed, %0d memory model errors", checks, failures,
             cfg.report.errors);
    if (failures == 0 && cfg.report.errors == 0 && checks > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED");
    end
  end

  initial begin
    repeat (TimeoutCycles) @(posedge clk);
    $fatal(1, "selftest: watchdog expired after %0d cycles", TimeoutCycles);
  end

endmodule
