module lup_bench_parts_tb;

  import lup_dv_pkg::*;
  import lup_tb_pkg::*;
  import lup_model_pkg::*;
  import lup_sb_pkg::*;

  localparam longint unsigned SqBase = 64'h0000_0001_0000;
  localparam longint unsigned CqBase = 64'h0000_0002_0000;
  localparam longint unsigned HBase = 64'h0000_1000_0000;
  localparam longint unsigned YBase = 64'h0000_2000_0000;
  localparam longint unsigned LlrBase = 64'h0000_4000_0000;
  localparam longint unsigned UserStride = 64'h0000_0010_0000;

  lup_axi_mem_cfg cfg;
  lup_scoreboard sb;
  int errors = 0;
  string prefix = "";

  function automatic void expect_true(bit condition, string text);
    if (condition) return;
    errors++;
    $error("%s", text);
  endfunction

  function automatic bit contains(string text, string part);
    for (int i = 0; i + part.len() <= text.len(); i++)
    if (text.substr(i, i + part.len() - 1) == part) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit reported(string part);
    foreach (cfg.report.messages[i]) if (contains(cfg.report.messages[i], part)) return 1'b1;
    return 1'b0;
  endfunction

  // a job over every user slot, with unaligned LLR buffers
  function automatic lup_job_desc make_job(int number, int stride, int qm_low, int qm_high);
    lup_job_desc desc = new();
    longint unsigned base = longint'(number) * 64'h0100_0000;
    desc.users = MaxUsers;
    desc.symbols = 2;
    desc.stride = stride;
    desc.nsc = 48;
    desc.h_base = HBase + base;
    desc.y_base = YBase + base;
    desc.y_pitch = 64'h0000_4000;
    desc.cookie = 64'hb0_0000_0000 + longint'(number);
    for (int u = 0; u < int'(MaxUsers); u++) begin
      desc.qm[u] = (u % 2 == 0) ? qm_low : qm_high;
      desc.llr_base[u] = LlrBase + base + longint'(u) * UserStride + longint'(13 * u + 3);
    end
    return desc;
  endfunction

  // the descriptor in memory, read back field by field
  function automatic void check_descriptor(lup_job_desc desc, longint unsigned addr);
    lup_job_desc copy = new();
    copy.read_from(cfg.mem, addr);
    expect_true(cfg.mem.count_written(addr, 2 * DescBytes) == DescBytes, $sformatf(
                "descriptor writer wrote %0d bytes, expected %0d",
                cfg.mem.count_written(
                    addr, 2 * DescBytes
                ),
                DescBytes
                ));
    expect_true(
        copy.users == desc.users && copy.nsc == desc.nsc && copy.stride == desc.stride &&
                copy.h_base == desc.h_base && copy.y_pitch == desc.y_pitch &&
                copy.cookie == desc.cookie,
        "descriptor header differs after the round trip");
    for (int u = 0; u < int'(MaxUsers); u++)
    expect_true(copy.qm[u] == desc.qm[u] && copy.llr_base[u] == desc.llr_base[u], $sformatf(
                "descriptor user %0d differs after the round trip", u));
    for (longint unsigned offset = 'h40 + 8 * MaxUsers; offset < DescBytes; offset++)
    expect_true(cfg.mem.read8(addr + offset) == 0, $sformatf(
                "descriptor reserved byte 0x%02x is not zero", offset));
  endfunction

  // stands in for the block: every LLR of the model, except the byte named, and the entry
  function automatic void emulate_block(lup_sb_job job, int cq_index, int bad_user,
                                        int skipped_user);
    lup_job_desc desc = job.desc;
    longint unsigned entry = CqBase + longint'(cq_index) * CplBytes;
    for (int u = 0; u < desc.users; u++) begin
      longint unsigned last = desc.llr_bytes(u) - 1;
      for (longint unsigned i = 0; i <= last; i++) begin
        byte value = job.result.llr[u][i];
        if (u == skipped_user && i == last) continue;
        if (u == bad_user && i == last) value = value ^ 8'h40;
        cfg.shadow.note_write(desc.llr_base[u] + i);
        cfg.mem.write8(desc.llr_base[u] + i, byte'(value));
      end
    end
    for (longint unsigned i = 0; i < CplBytes; i++) cfg.shadow.note_write(entry + i);
    cfg.mem.write64(entry + CplCookie, desc.cookie);
    cfg.mem.write32(entry + CplStatus, 32'(cq_index) << 16);
    cfg.mem.write32(entry + CplSaturations, 32'(job.result.saturations));
    cfg.mem.write32(entry + CplFloors, 32'(job.result.floors));
    cfg.mem.write32(entry + CplGated, 32'(job.result.gated));
    cfg.mem.write32(entry + CplSequence, 32'(cq_index));
    cfg.mem.write32(entry + CplReserved1, 0);
  endfunction

  // one slot through the plant, the descriptor writer, the model and the scoreboard
  task automatic run_job(input int number, input bit los, input int stride, input int qm_low,
                         input int qm_high, input int bad_user, input int skipped_user);
    lup_job_desc desc = make_job(number, stride, qm_low, qm_high);
    lup_plant plant = new(64'(1000 * los) + 64'(number) + 64'd1);
    lup_sb_job job;
    int errors_before = cfg.report.errors;
    int expected_errors = 0;
    plant.los = los;
    plant.snr_db = 30.0;
    plant.est_snr_db = 30.0;
    if (number == 0) plant.dump_prefix = prefix;

    desc.write_to(cfg.mem, SqBase + longint'(number) * DescBytes);
    plant.build(desc, cfg.mem);
    check_descriptor(desc, SqBase + longint'(number) * DescBytes);
    for (int u = 0; u < int'(MaxUsers); u++)
      expect_true(plant.bits[u].size() == int'(desc.llr_bytes(u)) && plant.gain[u] > 0.0, $sformatf(
                  "job %0d: the plant drew no slot for user %0d", number, u));
    expect_true(plant.saturations == 0, $sformatf(
                "job %0d: %0d plant samples clip at the nominal level", number, plant.saturations));

    job = sb.expect_job(desc, number);
    sb.attach_bits(job, plant);

    // a wrong byte is one mismatch and one job total, an unwritten one also a missing byte
    if (bad_user >= 0) expected_errors += 2;
    if (skipped_user >= 0)
      expected_errors += (job.result.llr[skipped_user][desc.llr_bytes(
          skipped_user
      )-1] != 0) ? 3 : 1;
    cfg.report.expect_errors = expected_errors > 0;
    emulate_block(job, number, bad_user, skipped_user);
    void'(sb.check_completion(number));
    cfg.report.expect_errors = 1'b0;
    $display("job %0d: %s channel, stride %0d, %0d users, %0d scoreboard errors, %0d expected",
             number, los ? "line-of-sight" : "multipath", stride, desc.users,
             cfg.report.errors - errors_before, expected_errors);
    expect_true(cfg.report.errors - errors_before == expected_errors, $sformatf(
                "job %0d: %0d scoreboard errors, expected %0d",
                number,
                cfg.report.errors - errors_before,
                expected_errors
                ));
    if (bad_user >= 0)
      expect_true(reported($sformatf("job %0d LLR mismatch: user %0d ", number, bad_user)),
                  $sformatf("job %0d: the mismatch of user %0d was not reported", number, bad_user
                  ));
    if (skipped_user >= 0)
      expect_true(
          reported($sformatf("job %0d user %0d: 1 LLR bytes never written", number, skipped_user)),
          $sformatf("job %0d: the unwritten byte of user %0d was not reported", number, skipped_user
          ));
    cfg.report.clear();
  endtask

  initial begin
    void'($value$plusargs("dump=%s", prefix));
    cfg = new(64'd7);
    sb = new(cfg, 1'b1);
    sb.cq_base = CqBase;
    sb.dump_prefix = prefix;

    run_job(0, 1'b1, 5, 2, 4, -1, -1);
    run_job(1, 1'b0, 15, 4, 2, -1, -1);
    run_job(2, 1'b0, 5, 2, 2, int'(MaxUsers) - 1, -1);
    run_job(3, 1'b1, 15, 4, 4, -1, int'(MaxUsers) - 3);
    expect_true(sb.jobs_checked == 4 && sb.pending.size() == 0, $sformatf(
                "%0d jobs checked, %0d pending", sb.jobs_checked, sb.pending.size()));

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
