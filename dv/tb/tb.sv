module tb;

  import lup_pkg::*;
  import lup_dv_pkg::*;
  import lup_tb_pkg::*;
  import lup_model_pkg::*;
  import lup_sb_pkg::*;

  localparam int unsigned ClockHalf = 5;
  localparam int unsigned ResetCycles = 10;

  // The job patterns of the tests list eight users, and every build takes eight. A job with
  // more users repeats its pattern, and the packages keep the build's own user count.
  localparam int unsigned MaxUsers = 8;

  // register offsets
  localparam logic [ApbAddrWidth-1:0] RegId = 12'h000;
  localparam logic [ApbAddrWidth-1:0] RegBuild = 12'h004;
  localparam logic [ApbAddrWidth-1:0] RegCtrl = 12'h008;
  localparam logic [ApbAddrWidth-1:0] RegStatus = 12'h00c;
  localparam logic [ApbAddrWidth-1:0] RegIrqStatus = 12'h010;
  localparam logic [ApbAddrWidth-1:0] RegIrqEnable = 12'h014;
  localparam logic [ApbAddrWidth-1:0] RegHaltCause = 12'h018;
  localparam logic [ApbAddrWidth-1:0] RegWdogLimit = 12'h01c;
  localparam logic [ApbAddrWidth-1:0] RegSqBaseLo = 12'h020;
  localparam logic [ApbAddrWidth-1:0] RegSqBaseHi = 12'h024;
  localparam logic [ApbAddrWidth-1:0] RegSqTail = 12'h028;
  localparam logic [ApbAddrWidth-1:0] RegSqHead = 12'h02c;
  localparam logic [ApbAddrWidth-1:0] RegCqBaseLo = 12'h030;
  localparam logic [ApbAddrWidth-1:0] RegCqBaseHi = 12'h034;
  localparam logic [ApbAddrWidth-1:0] RegCqHead = 12'h038;
  localparam logic [ApbAddrWidth-1:0] RegCqTail = 12'h03c;
  localparam logic [ApbAddrWidth-1:0] RegLastStatus = 12'h040;
  localparam logic [ApbAddrWidth-1:0] RegLastSaturations = 12'h044;
  localparam logic [ApbAddrWidth-1:0] RegLastFloors = 12'h048;
  localparam logic [ApbAddrWidth-1:0] RegLastGated = 12'h04c;
  localparam logic [ApbAddrWidth-1:0] RegLastSequence = 12'h050;
  localparam logic [ApbAddrWidth-1:0] RegLastCookieLo = 12'h054;
  localparam logic [ApbAddrWidth-1:0] RegLastCookieHi = 12'h058;

  // the registers after ID and BUILD, which read 0 after reset
  localparam logic [ApbAddrWidth-1:0] ZeroAtReset[21] = '{
      RegCtrl,
      RegStatus,
      RegIrqStatus,
      RegIrqEnable,
      RegHaltCause,
      RegWdogLimit,
      RegSqBaseLo,
      RegSqBaseHi,
      RegSqTail,
      RegSqHead,
      RegCqBaseLo,
      RegCqBaseHi,
      RegCqHead,
      RegCqTail,
      RegLastStatus,
      RegLastSaturations,
      RegLastFloors,
      RegLastGated,
      RegLastSequence,
      RegLastCookieLo,
      RegLastCookieHi
  };

  // block "LUP", version 1.0
  localparam logic [31:0] IdValue = {"LUP", 4'd1, 4'd3};
  localparam int unsigned CtrlEnable = 0;
  localparam int unsigned CtrlAbort = 1;
  localparam int unsigned StatusBusy = 1;
  localparam int unsigned StatusHalted = 3;
  localparam int unsigned StatusHung = 4;
  localparam int unsigned StatusCqFull = 5;
  localparam int unsigned IrqDone = 0;
  localparam int unsigned IrqHalt = 1;
  localparam int unsigned IrqWdog = 2;
  localparam int unsigned RingMask = 63;

  // memory map of the tests
  localparam longint unsigned SqBase = 64'h0000_0001_0000;
  localparam longint unsigned CqBase = 64'h0000_0002_0000;
  // each region has room for the inputs or LLRs of 2^18 jobs
  localparam longint unsigned HRegion = 64'h1000_0000_0000;
  localparam longint unsigned YRegion = 64'h2000_0000_0000;
  localparam longint unsigned LlrRegion = 64'h3000_0000_0000;
  localparam longint unsigned PriorRegion = 64'h5000_0000_0000;
  localparam longint unsigned JobStride = 64'h0000_0400_0000;
  localparam longint unsigned UserStride = 64'h0000_0020_0000;

  localparam int unsigned RingSize = 64;
  localparam longint unsigned CplEntryBytes = 32;

  function automatic bit in_cq_ring(longint unsigned addr);
    return addr >= CqBase && addr < CqBase + RingSize * CplEntryBytes;
  endfunction

  function automatic bit in_sq_ring(longint unsigned addr);
    return addr >= SqBase && addr < SqBase + RingSize * DescBytes;
  endfunction

  localparam longint unsigned CarrierLimit = 52000;
  localparam longint unsigned Fr1CarrierLimit = 212000;
  localparam int unsigned WdogQuiet = 3000;
  localparam real BerCheckSnr = 25.0;

`ifdef LUP_FR1
  localparam bit Fr1Build = 1'b1;
`else
  localparam bit Fr1Build = 1'b0;
`endif

  // configuration of the build under test
`ifdef LUP_L16
  localparam cfg_t BuildCfg = CfgL16;
`elsif LUP_FR1
  localparam cfg_t BuildCfg = CfgFr1;
`else
  localparam cfg_t BuildCfg = CfgFr2;
`endif

  logic clk;
  logic rst_n;
  logic irq;
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  axi_rd_req_t rd_req;
  axi_rd_rsp_t rd_rsp;
  axi_wr_req_t wr_req;
  axi_wr_rsp_t wr_rsp;

  longint unsigned cycle;
  longint unsigned timeout_cycles;
  string test_name;
  int seed;
  int checks;
  int failures;

  lup_axi_mem_cfg mem_cfg;
  lup_scoreboard sb;
  int sq_tail;
  int cq_head;
  int jobs_built;
  longint unsigned doorbell_cycle;
  longint unsigned first_irq_cycle;

  // the clock starts after the reset edge, so no flop samples before reset
  initial begin
    clk = 1'b0;
    #(2 * ClockHalf);
    forever #(ClockHalf) clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // design under test
`ifdef LUP_L16
`define LUP_TB_DUT lup_l16
`elsif LUP_FR1
`define LUP_TB_DUT lup_fr1
`else
`define LUP_TB_DUT lup_fr2
`endif

  `LUP_TB_DUT u_dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .apb_req_i   (apb_req),
    .apb_rsp_o   (apb_rsp),
    .axi_rd_req_o(rd_req),
    .axi_rd_rsp_i(rd_rsp),
    .axi_wr_req_o(wr_req),
    .axi_wr_rsp_i(wr_rsp),
    .irq_o       (irq)
  );

`undef LUP_TB_DUT

  // The memory is reset with the block unless a test resets the block alone. A test can
  // hold the AW of completion entries, which the memory then does not see.
  logic mem_rst_n;
  bit block_reset_alone;
  bit hold_cpl_aw;
  logic cpl_aw_held;
  axi_wr_req_t mem_wr_req;
  axi_wr_rsp_t mem_wr_rsp;

  assign mem_rst_n = rst_n || block_reset_alone;

  always_comb begin
    cpl_aw_held = hold_cpl_aw && wr_req.aw_valid && in_cq_ring(longint'(wr_req.aw.addr));
    mem_wr_req = wr_req;
    wr_rsp = mem_wr_rsp;
    if (cpl_aw_held) begin
      mem_wr_req.aw_valid = 1'b0;
      wr_rsp.aw_ready = 1'b0;
    end
  end

  lup_axi_mem u_mem (
    .clk_i   (clk),
    .rst_ni  (mem_rst_n),
    .rd_req_i(rd_req),
    .rd_rsp_o(rd_rsp),
    .wr_req_i(mem_wr_req),
    .wr_rsp_o(mem_wr_rsp)
  );

  lup_apb_host u_apb (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .apb_req_o(apb_req),
    .apb_rsp_i(apb_rsp)
  );

  // port monitors

  // Outside reset RREADY and BREADY stay high. From the assertion of rst_ni until RREADY
  // rises, the first cycle after the block leaves reset, nothing may be accepted or started.
  localparam int unsigned MaxResetRelease = 64;

  bit port_checks;
  bit block_in_reset;
  int reset_leaves;
  int port_errors;
  longint unsigned reset_assert_time;
  longint unsigned reset_release_cycle;
  longint unsigned reset_leave_cycle;
  int unsigned released_for;
  bit first_edge_seen;

  function automatic void port_error(string text);
    port_errors++;
    if (port_errors <= 10) $error("%s, cycle %0d: %s", test_name, cycle, text);
  endfunction

  initial begin
    port_checks = 1'b1;
    block_in_reset = 1'b1;
    reset_leaves = 0;
    port_errors = 0;
    reset_assert_time = 0;
    reset_release_cycle = 0;
    reset_leave_cycle = 0;
    released_for = 0;
    first_edge_seen = 1'b0;
    block_reset_alone = 1'b0;
    hold_cpl_aw = 1'b0;
  end

  always @(negedge rst_n) begin
    block_in_reset = 1'b1;
    reset_assert_time = $time;
    released_for = 0;
  end

  always @(posedge rst_n) reset_release_cycle = cycle;

  always @(posedge clk) first_edge_seen <= 1'b1;

  always @(negedge clk) begin
    if (port_checks && first_edge_seen && $time > reset_assert_time) begin
      if (block_in_reset) begin
        if (rst_n && rd_req.r_ready === 1'b1) begin
          block_in_reset = 1'b0;
          reset_leaves++;
          reset_leave_cycle = cycle;
          if (wr_req.b_ready !== 1'b1) port_error("RREADY rose after reset without BREADY");
        end else begin
          if (apb_rsp.pready !== 1'b0) port_error("PREADY high while the block is in reset");
          if (rd_req.ar_valid !== 1'b0 || rd_req.r_ready !== 1'b0 ||
              wr_req.aw_valid !== 1'b0 || wr_req.w_valid !== 1'b0 || wr_req.b_ready !== 1'b0)
            port_error($sformatf(
                       "in reset: ARVALID %b RREADY %b AWVALID %b WVALID %b BREADY %b",
                       rd_req.ar_valid,
                       rd_req.r_ready,
                       wr_req.aw_valid,
                       wr_req.w_valid,
                       wr_req.b_ready
                       ));
          if (rst_n) released_for++;
          if (released_for > MaxResetRelease) begin
            port_error($sformatf("still in reset %0d cycles after release", MaxResetRelease));
            block_in_reset = 1'b0;
          end
        end
      end else if (rst_n && (rd_req.r_ready !== 1'b1 || wr_req.b_ready !== 1'b1)) begin
        port_error($sformatf("RREADY %b BREADY %b outside reset", rd_req.r_ready, wr_req.b_ready));
      end
    end
  end

  // handshakes and edges, taken at the falling edge where every value has settled
  longint unsigned irq_rise_cycle;
  longint unsigned irq_fall_cycle;
  longint unsigned apb_done_cycle;
  longint unsigned desc_ar_count;
  longint unsigned desc_ar_cycle;
  longint unsigned cpl_aw_count;
  longint unsigned cpl_aw_cycle;
  longint unsigned cpl_b_count;
  longint unsigned cpl_b_cycle;
  longint unsigned cpl_b_errors;
  longint unsigned watch_lo;
  longint unsigned watch_hi;
  longint unsigned watch_ar_cycle;
  longint unsigned read_error_cycle;
  longint unsigned last_r_cycle;
  longint unsigned last_b_cycle;
  longint unsigned aw_addrs[$];
  bit irq_before;
  bit cpl_aw_waiting;
  longint unsigned first_h_read[int];
  longint unsigned entries_at_h_read[int];

  function automatic void clear_port_events();
    irq_rise_cycle = 0;
    irq_fall_cycle = 0;
    apb_done_cycle = 0;
    desc_ar_count = 0;
    desc_ar_cycle = 0;
    cpl_aw_count = 0;
    cpl_aw_cycle = 0;
    cpl_b_count = 0;
    cpl_b_cycle = 0;
    cpl_b_errors = 0;
    watch_lo = 0;
    watch_hi = 0;
    watch_ar_cycle = 0;
    read_error_cycle = 0;
    last_r_cycle = 0;
    last_b_cycle = 0;
  endfunction

  initial begin
    clear_port_events();
    irq_before = 1'b0;
    cpl_aw_waiting = 1'b0;
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      aw_addrs.delete();
      cpl_aw_waiting = 1'b0;
    end else begin
      if (irq === 1'b1 && !irq_before) irq_rise_cycle = cycle;
      if (irq === 1'b0 && irq_before) irq_fall_cycle = cycle;
      irq_before = irq === 1'b1;
      if (apb_req.psel && apb_req.penable && apb_rsp.pready) apb_done_cycle = cycle;

      // reads
      if (rd_req.ar_valid && rd_rsp.ar_ready) begin
        longint unsigned addr;
        addr = longint'(rd_req.ar.addr);
        if (in_sq_ring(addr)) begin
          desc_ar_count++;
          desc_ar_cycle = cycle;
        end
        if (addr >= watch_lo && addr < watch_hi && watch_ar_cycle == 0) watch_ar_cycle = cycle;
        if (addr >= HRegion && addr < YRegion) begin
          int key;
          key = int'((addr - HRegion) / JobStride);
          if (!first_h_read.exists(key)) begin
            first_h_read[key] = cycle;
            entries_at_h_read[key] = cpl_b_count;
          end
        end
      end
      if (rd_rsp.r_valid && rd_req.r_ready) begin
        last_r_cycle = cycle;
        if (rd_rsp.r.resp[1] && read_error_cycle == 0) read_error_cycle = cycle;
      end

      // writes; responses return in AW order
      if (wr_req.aw_valid && in_cq_ring(longint'(wr_req.aw.addr)) && !cpl_aw_waiting) begin
        cpl_aw_waiting = 1'b1;
        cpl_aw_count++;
        cpl_aw_cycle = cycle;
      end
      if (wr_req.aw_valid && wr_rsp.aw_ready) begin
        aw_addrs.push_back(longint'(wr_req.aw.addr));
        cpl_aw_waiting = 1'b0;
      end
      if (wr_rsp.b_valid && wr_req.b_ready) begin
        longint unsigned addr;
        addr = aw_addrs.size() > 0 ? aw_addrs.pop_front() : 0;
        last_b_cycle = cycle;
        if (in_cq_ring(addr)) begin
          cpl_b_count++;
          cpl_b_cycle = cycle;
          if (wr_rsp.b.resp[1]) cpl_b_errors++;
        end
      end
    end
  end

  // checks

  function automatic void expect_true(bit condition, string text);
    checks++;
    if (!condition) begin
      failures++;
      $error("%s: %s", test_name, text);
    end
  endfunction

  task automatic reg_check(input logic [ApbAddrWidth-1:0] addr, input logic [31:0] expected,
                           input logic [31:0] mask, input string name);
    logic [31:0] value;
    u_apb.read_ok(addr, value);
    expect_true((value & mask) == (expected & mask), $sformatf(
                "%s reads 0x%08x, expected 0x%08x under mask 0x%08x", name, value, expected, mask));
  endtask

  // BUILD of the interface specification: USERS, ANTENNAS, LANES, then SOFT, CSETS, IRC, GATING,
  // FFT and VARIANT
  function automatic logic [31:0] build_value();
    return {
      8'(Users),
      8'd64,
      8'd16,
      2'h0,
      BuildCfg.has_soft_input,
      1'b1,
      1'b1,
      !Fr1Build,
      !Fr1Build,
      Fr1Build
    };
  endfunction

  // engine bring-up

  task automatic engine_init(input int unsigned wdog_limit);
    logic [31:0] build;
    logic [31:0] expected = build_value();
    reg_check(RegId, IdValue, '1, "ID");
    u_apb.read_ok(RegBuild, build);
    expect_true(build[7:0] == expected[7:0], $sformatf("BUILD options 0x%08x", build));
    expect_true(build[31:8] == expected[31:8], $sformatf("BUILD dimensions 0x%08x", build));
    reg_check(RegStatus, 32'h0, '1, "STATUS after reset");
    u_apb.write_ok(RegSqBaseLo, SqBase[31:0]);
    u_apb.write_ok(RegSqBaseHi, {16'h0, SqBase[47:32]});
    u_apb.write_ok(RegCqBaseLo, CqBase[31:0]);
    u_apb.write_ok(RegCqBaseHi, {16'h0, CqBase[47:32]});
    reg_check(RegSqBaseLo, SqBase[31:0], '1, "SQ_BASE_LO");
    reg_check(RegCqBaseLo, CqBase[31:0], '1, "CQ_BASE_LO");
    u_apb.write_ok(RegWdogLimit, wdog_limit);
    u_apb.write_ok(RegIrqEnable, 32'(1 << IrqDone));
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
    reg_check(RegStatus, 32'(1 << CtrlEnable), 32'h3f, "STATUS after enable");
    sq_tail = 0;
    cq_head = 0;
    sb.cq_base = CqBase;
  endtask

  // a job with its own address ranges and a plant slot behind it
  function automatic lup_job_desc make_job(int users, int symbols, int stride, int nsc, int mode,
                                           input int qm[MaxUsers]);
    lup_job_desc desc = new();
    longint unsigned base = longint'(jobs_built) * JobStride;
    if (nsc % 12 != 0)
      $fatal(1, "%s: %0d subcarriers is not whole resource blocks", test_name, nsc);
    desc.users = users;
    desc.symbols = symbols;
    desc.stride = stride;
    desc.mode = mode;
    desc.nsc = nsc;
    desc.h_base = HRegion + base;
    desc.y_base = YRegion + base;
    desc.y_pitch = longint'(((nsc * 256 + 127) / 128) * 128 + 384);
    desc.cookie = 64'h1c00_0000_0000_0000 | (longint'(seed) << 16) | longint'(jobs_built);
    for (int u = 0; u < int'(lup_dv_pkg::MaxUsers); u++) begin
      desc.qm[u] = (u < users) ? qm[u%MaxUsers] : 0;
      desc.llr_base[u] = (u < users) ?
          LlrRegion + base + longint'(u) * UserStride + longint'(37 * u + 5) : 0;
    end
    jobs_built++;
    return desc;
  endfunction

  // a descriptor that fails check code and passes every earlier one
  function automatic void break_check(lup_job_desc desc, int code);
    case (desc_error_e'(code))
      DescUsers: desc.users = 0;
      DescSymbols: desc.symbols = 14;
      DescNsc: desc.nsc = 30;
      DescStride: desc.stride = 10;
      DescMode: desc.mode = 2;
      DescQm: desc.qm[1] = 5;
      DescHBase: desc.h_base = (64'h1 << AddrWidth) - 128;
      DescYBase: desc.y_base = desc.y_base + 64;
      DescYPitch: desc.y_pitch = desc.y_pitch + 32;
      DescLlrBase: desc.llr_base[1] = (64'h1 << AddrWidth) - 50;
      DescLlrOverlap: desc.llr_base[1] = desc.llr_base[0] + 10;
      default: ;
    endcase
  endfunction

  // writes the descriptor at the tail and registers what the job must produce
  task automatic submit(input lup_job_desc desc, input lup_plant plant, output lup_sb_job job,
                        input int status = JobOk, input int detail = 0,
                        input bit full_check = 1'b0);
    desc.write_to(mem_cfg.mem, SqBase + longint'(sq_tail) * DescBytes);
    job = sb.expect_job(desc, sq_tail, status, detail, full_check);
    // at high SNR every hard decision of a static channel must match the transmitted bits
    if (plant != null && plant.snr_db >= BerCheckSnr && !plant.noiseless &&
        plant.doppler_hz == 0.0)
      sb.attach_bits(job, plant);
    sq_tail = (sq_tail + 1) & RingMask;
  endtask

  // a byte that is reserved in every descriptor of the build: the second word of bits per
  // symbol with 8 users, the tail with 16
  localparam longint unsigned ReservedByte = (Users > 8) ? 64'hc0 : 64'h34;

  // descriptor at the tail with nonzero bytes in its reserved fields
  task automatic submit_reserved(input lup_job_desc desc, output lup_sb_job job, input int status,
                                 input int detail, input longint unsigned offset = ReservedByte);
    int index = sq_tail;
    submit(desc, null, job, status, detail);
    mem_cfg.mem.write8(SqBase + longint'(index) * DescBytes + offset,
                       (offset == OptionsOffset) ? 8'h02 : 8'h01);
  endtask

  // a job that fails check code, with nothing to read or write
  task automatic submit_bad(input int code, output lup_sb_job job);
    int qm[MaxUsers] = '{2, 4, 0, 0, 0, 0, 0, 0};
    lup_job_desc desc = make_job(2, 1, 5, 24, 0, qm);
    break_check(desc, code);
    if (code == int'(DescReserved)) submit_reserved(desc, job, JobDescError, code);
    else submit(desc, null, job, JobDescError, code);
  endtask

  // a job with a plant slot of its own behind it
  task automatic submit_drawn(input lup_job_desc desc, input int salt, output lup_sb_job job);
    lup_plant plant = draw(desc, salt);
    plant.build(desc, mem_cfg.mem);
    submit(desc, plant, job);
  endtask

  // a plant slot for the job; the first job of a test, or the one of +dump_job, dumps its
  // files when asked
  function automatic lup_plant draw(lup_job_desc desc, int salt);
    lup_plant plant = new(longint'(seed) * 1009 + longint'(salt));
    string prefix;
    int dump_job = 1;
    void'($value$plusargs("dump_job=%d", dump_job));
    if (jobs_built == dump_job && $value$plusargs("dump=%s", prefix)) plant.dump_prefix = prefix;
    return plant;
  endfunction

  task automatic doorbell();
    u_apb.write_ok(RegSqTail, 32'(sq_tail));
    doorbell_cycle = cycle;
  endtask

  // checks the completion entries up to CQ_TAIL, at most limit of them, and frees them
  task automatic take_entries(input int limit, output int taken);
    logic [31:0] value;
    taken = 0;
    u_apb.read_ok(RegCqTail, value);
    while (cq_head != int'(value[5:0]) && taken < limit) begin
      void'(sb.check_completion(cq_head));
      cq_head = (cq_head + 1) & RingMask;
      taken++;
    end
    u_apb.write_ok(RegCqHead, 32'(cq_head));
  endtask

  // waits for the interrupt and checks every completion entry until count jobs are done
  task automatic drain(input int count);
    int done = 0;
    int taken;
    logic [31:0] value;
    first_irq_cycle = 0;
    while (done < count) begin
      while (!irq) @(negedge clk);
      if (first_irq_cycle == 0) first_irq_cycle = cycle;
      u_apb.read_ok(RegIrqStatus, value);
      expect_true(value[IrqDone], $sformatf("irq high with IRQ_STATUS 0x%08x", value));
      u_apb.write_ok(RegIrqStatus, 32'(1 << IrqDone));
      take_entries(int'(RingSize), taken);
      done += taken;
    end
    expect_true(done == count, $sformatf("%0d completions for %0d jobs", done, count));
  endtask

  // last-job registers and idle state once every job is done
  task automatic check_idle(input lup_sb_job last_job, input int last_sequence,
                            input int halt_cause = 0);
    repeat (2) @(posedge clk);
    reg_check(RegStatus, 32'(1 << CtrlEnable), 32'h0000_033f | 32'(1 << StatusBusy),
              "STATUS when idle");
    reg_check(RegSqHead, 32'(sq_tail), 32'h3f, "SQ_HEAD");
    reg_check(RegCqTail, 32'(cq_head), 32'h3f, "CQ_TAIL");
    reg_check(RegLastStatus,
              32'h8000_0000 | 32'(last_job.ring_index << 16) |
              32'(last_job.detail << 8) | 32'(last_job.status),
              32'h80ff_ffff, "LAST_STATUS");
    reg_check(RegLastSequence, 32'(last_sequence), '1, "LAST_SEQUENCE");
    reg_check(RegLastCookieLo, last_job.desc.cookie[31:0], '1, "LAST_COOKIE_LO");
    reg_check(RegLastCookieHi, last_job.desc.cookie[63:32], '1, "LAST_COOKIE_HI");
    if (last_job.check_llrs) begin
      reg_check(RegLastSaturations, 32'(last_job.result.saturations), '1, "LAST_SATURATIONS");
      reg_check(RegLastFloors, 32'(last_job.result.floors), '1, "LAST_FLOORS");
      reg_check(RegLastGated, 32'(last_job.result.gated), '1, "LAST_GATED");
    end
    reg_check(RegHaltCause, 32'(halt_cause), 32'hff, "HALT_CAUSE");
    expect_true(!irq, "irq still high after every completion was cleared");
  endtask

  // rings the doorbell, takes count completions and checks the idle state after them
  task automatic run_jobs(input int count, input lup_sb_job last_job, input int last_sequence,
                          input int halt_cause = 0);
    doorbell();
    drain(count);
    check_idle(last_job, last_sequence, halt_cause);
  endtask

  // a job from idle with its inputs in memory, which the test aborts or resets away
  task automatic start_cut_job(input lup_job_desc desc, input int salt, output lup_sb_job job);
    lup_plant plant = draw(desc, salt);
    plant.build(desc, mem_cfg.mem);
    engine_init(0);
    submit(desc, null, job, JobAborted);
    doorbell();
  endtask

  // one carrier job from idle, timed from the doorbell to the completion interrupt
  task automatic run_carrier(input lup_job_desc desc, input lup_plant plant,
                             input longint unsigned limit, output longint unsigned elapsed);
    lup_sb_job job;
    engine_init(0);
    submit(desc, plant, job);
    run_jobs(1, job, 0);
    elapsed = first_irq_cycle - doorbell_cycle;
    $display("%s: %0d cycles from doorbell to completion interrupt, limit %0d", test_name, elapsed,
             limit);
    expect_true(elapsed <= limit, $sformatf("carrier took %0d cycles", elapsed));
  endtask

  // two users on one beam with no noise: a singular Gram matrix and floored pivots
  task automatic run_rank_deficient(input int users, input int qm[MaxUsers], input int salt);
    lup_job_desc desc = make_job(users, 1, 5, 24, 0, qm);
    lup_plant plant = draw(desc, salt);
    lup_sb_job job;
    plant.same_beam_users = 1;
    plant.noiseless = 1'b1;
    plant.perfect_estimate = 1'b1;
    plant.build(desc, mem_cfg.mem);
    expect_true(desc.noise_var == 0, "noise variance is not zero");
    engine_init(0);
    submit(desc, null, job);
    expect_true(job.result.floors > 0, "the model floors no pivot, so the case is not exercised");
    run_jobs(1, job, 0);
  endtask

  // one job from idle, which the FR1 build refuses in beamspace mode
  task automatic run_one_job(input lup_job_desc desc, input lup_plant plant, output lup_sb_job job);
    plant.build(desc, mem_cfg.mem);
    engine_init(0);
    if (Fr1Build && desc.mode != 0) submit(desc, null, job, JobDescError, int'(DescMode));
    else submit(desc, plant, job);
    run_jobs(1, job, 0);
  endtask

  // a bus error on the range ends the first job, and a second job follows it
  task automatic run_bus_error(input lup_job_desc first, input lup_job_desc second, input int salt,
                               input bit is_write, input longint unsigned lo,
                               input longint unsigned len);
    lup_plant  plant = draw(first, salt);
    lup_sb_job job;
    plant.build(first, mem_cfg.mem);
    mem_cfg.add_error_range(is_write, lo, len);
    engine_init(0);
    submit(first, null, job, is_write ? JobWriteError : JobReadError);
    submit_drawn(second, salt + 1, job);
    run_jobs(2, job, 1);
    if (is_write) expect_true(mem_cfg.write_errors_sent > 0, "no write error was sent");
    else expect_true(mem_cfg.read_errors_sent > 0, "no read error was sent");
  endtask

  // tests

  task automatic test_e2e_small();
    int qm[MaxUsers] = '{2, 4, 6, 8, 2, 4, 6, 8};
    int users = $test$plusargs("all_users") ? int'(Users) : 8;
    lup_job_desc desc = make_job(users, 2, 5, 60, 0, qm);
    lup_plant plant = draw(desc, 1);
    lup_sb_job job;

    // low enough that most LLRs stay below saturation
    plant.snr_db = 10.0;
    plant.est_snr_db = 10.0;
    plant.build(desc, mem_cfg.mem);
    $display("%s: %s", test_name, desc.sprint());

    engine_init(0);
    submit(desc, plant, job);
    run_jobs(1, job, 0);
    $display("%s: %0d cycles from doorbell to interrupt", test_name,
             first_irq_cycle - doorbell_cycle);
  endtask

  task automatic test_fr2_carrier();
    int qm[MaxUsers] = '{8, 8, 8, 8, 8, 8, 8, 8};
    int mode = 0;
    lup_job_desc desc;
    lup_plant plant;
    longint unsigned elapsed;
    // +mode=1 runs the carrier in beamspace mode
    void'($value$plusargs("mode=%d", mode));
    desc  = make_job(8, 13, 5, 792, mode, qm);
    plant = draw(desc, 2);
    plant.build(desc, mem_cfg.mem);
    mem_cfg.read_latency = 200;
    mem_cfg.drop_period  = 8;

    run_carrier(desc, plant, CarrierLimit, elapsed);
    $display("%s: peak outstanding %0d reads, %0d writes", test_name,
             mem_cfg.peak_read_outstanding, mem_cfg.peak_write_outstanding);
  endtask

  task automatic test_fr1_carrier();
    int qm[MaxUsers] = '{8, 8, 8, 8, 8, 8, 8, 8};
    lup_job_desc desc = make_job(8, 13, 5, 3276, 0, qm);
    lup_plant plant = draw(desc, 3);
    longint unsigned elapsed;
    plant.spacing_hz = 30.0e3;
    plant.delay_spread_s = 100.0e-9;
    plant.build(desc, mem_cfg.mem);

    run_carrier(desc, plant, Fr1CarrierLimit, elapsed);
    expect_true(Fr1Build, "the FR1 carrier runs on the FR1 build");
  endtask

  task automatic test_one_rb();
    int qm[MaxUsers] = '{2, 0, 0, 0, 0, 0, 0, 0};
    lup_job_desc desc = make_job(1, 1, 5, 12, 0, qm);
    lup_plant plant = draw(desc, 4);
    lup_sb_job job;
    run_one_job(desc, plant, job);
  endtask

  // stride 15 from idle, antenna mode then beamspace mode
  task automatic test_stride15_idle();
    int qm[MaxUsers] = '{4, 4, 4, 4, 0, 0, 0, 0};
    lup_job_desc first = make_job(4, 3, 15, 48, 0, qm);
    lup_plant plant = draw(first, 5);
    lup_job_desc second;
    lup_sb_job job;
    plant.build(first, mem_cfg.mem);
    engine_init(0);
    submit(first, plant, job);
    doorbell();
    drain(1);

    second = make_job(4, 3, 15, 60, 1, qm);
    plant  = draw(second, 6);
    plant.build(second, mem_cfg.mem);
    if (Fr1Build) submit(second, null, job, JobDescError, int'(DescMode));
    else submit(second, plant, job);
    run_jobs(1, job, 1);
  endtask

  task automatic test_beamspace_small();
    int qm[MaxUsers] = '{8, 6, 4, 2, 8, 6, 0, 0};
    lup_job_desc desc = make_job(6, 2, 5, 36, 1, qm);
    lup_plant plant = draw(desc, 7);
    lup_sb_job job;
    plant.los = 1'b1;
    run_one_job(desc, plant, job);
  endtask

  // nonzero thresholds; the FR1 build ignores them
  task automatic test_gating();
    int qm[MaxUsers] = '{6, 6, 6, 6, 0, 0, 0, 0};
    lup_job_desc desc = make_job(4, 2, 5, 36, 1, qm);
    lup_plant plant = draw(desc, 8);
    lup_sb_job job;
    plant.los = 1'b1;
    desc.thr_data = 32'h0100;
    desc.thr_matrix = 32'h0040;
    if (Fr1Build) desc.mode = 0;
    run_one_job(desc, plant, job);
    if (!Fr1Build) expect_true(job.result.gated > 0, "the thresholds gate nothing in the model");
  endtask

  // back-to-back jobs with different strides under write backpressure
  task automatic test_two_jobs();
    int qm_a[MaxUsers] = '{8, 2, 4, 6, 8, 0, 0, 0};
    int qm_b[MaxUsers] = '{4, 4, 0, 0, 0, 0, 0, 0};
    lup_job_desc first = make_job(5, 4, 5, 96, 0, qm_a);
    lup_job_desc second = make_job(2, 3, 15, 84, 0, qm_b);
    lup_plant plant = draw(first, 9);
    lup_sb_job job;
    plant.build(first, mem_cfg.mem);
    mem_cfg.write_latency = 300;
    mem_cfg.drop_period   = 3;
    engine_init(0);
    submit(first, plant, job);
    submit_drawn(second, 10, job);
    run_jobs(2, job, 1);
  endtask

  task automatic test_rank_deficient();
    int qm[MaxUsers] = '{4, 4, 0, 0, 0, 0, 0, 0};
    run_rank_deficient(2, qm, 11);
  endtask

  // every descriptor check, in code order, then a good job behind them
  task automatic test_desc_errors();
    int qm[MaxUsers] = '{2, 4, 0, 0, 0, 0, 0, 0};
    lup_job_desc desc;
    lup_sb_job job;
    engine_init(0);
    for (int code = int'(DescUsers); code <= int'(DescReserved); code++) submit_bad(code, job);
    desc = make_job(2, 1, 5, 24, 0, qm);
    submit_drawn(desc, 12, job);
    run_jobs(int'(DescReserved) + 1, job, int'(DescReserved));
  endtask

  // read error in mid-group of the first job while the second prefetches
  task automatic test_read_error();
    int qm[MaxUsers] = '{4, 6, 0, 0, 0, 0, 0, 0};
    lup_job_desc first = make_job(2, 13, 5, 72, 0, qm);
    lup_job_desc second = make_job(2, 2, 5, 36, 0, qm);
    run_bus_error(first, second, 13, 1'b0, first.y_addr(6, 16), 16 * VectorBytes);
  endtask

  // error responses to the LLR writes of the first job
  task automatic test_write_error();
    int qm[MaxUsers] = '{6, 2, 0, 0, 0, 0, 0, 0};
    lup_job_desc first = make_job(2, 2, 5, 36, 0, qm);
    lup_job_desc second = make_job(2, 2, 15, 36, 0, qm);
    run_bus_error(first, second, 23, 1'b1, first.llr_base[1] + 40, 8);
  endtask

  // abort during the first H reads, then a restart
  task automatic test_abort();
    int qm[MaxUsers] = '{8, 8, 0, 0, 0, 0, 0, 0};
    lup_job_desc first = make_job(2, 13, 5, 96, 0, qm);
    lup_job_desc second;
    lup_sb_job job;
    logic [31:0] value;
    start_cut_job(first, 15, job);
    while (mem_cfg.read_bursts < 2) @(negedge clk);
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlAbort));
    drain(1);
    reg_check(RegHaltCause, 32'd1, 32'hff, "HALT_CAUSE after abort");
    u_apb.read_ok(RegStatus, value);
    expect_true(!value[CtrlEnable] && value[StatusHalted] && !value[StatusBusy], $sformatf(
                "STATUS 0x%08x after abort", value));
    u_apb.read_ok(RegIrqStatus, value);
    expect_true(!value[IrqHalt], "abort raised IRQ_STATUS.HALT");

    // restart
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
    reg_check(RegStatus, 32'(1 << CtrlEnable), 32'h1f, "STATUS after restart");
    second = make_job(2, 2, 15, 48, 0, qm);
    submit_drawn(second, 16, job);
    doorbell();
    drain(1);
  endtask

  // reset with bursts open, memory reset with it, then an access at once and a new job
  task automatic test_reset_traffic();
    int qm[MaxUsers] = '{6, 6, 6, 0, 0, 0, 0, 0};
    lup_job_desc first = make_job(3, 13, 5, 96, 0, qm);
    lup_job_desc second;
    lup_plant plant;
    lup_sb_job job;
    logic [31:0] value;
    start_cut_job(first, 17, job);
    while (mem_cfg.read_bursts < 8 || mem_cfg.write_bursts < 1) @(negedge clk);
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // the first access waits out the block's reset synchronizer
    u_apb.allow_wait_states = 1'b1;
    u_apb.read_ok(RegId, value);
    u_apb.allow_wait_states = 1'b0;
    expect_true(value == IdValue, $sformatf("ID reads 0x%08x after reset", value));
    mem_cfg.shadow.remove_job(job.number);
    sb.pending.delete();
    sb.next_sequence = 0;
    reg_check(RegSqHead, 32'h0, '1, "SQ_HEAD after reset");
    reg_check(RegCqTail, 32'h0, '1, "CQ_TAIL after reset");
    reg_check(RegLastStatus, 32'h0, '1, "LAST_STATUS after reset");

    second = make_job(3, 2, 5, 48, 0, qm);
    plant  = draw(second, 18);
    plant.build(second, mem_cfg.mem);
    engine_init(0);
    sb.cq_first = -sb.jobs_submitted;
    submit(second, plant, job);
    run_jobs(1, job, 0);
  endtask

  // a full completion ring holds the finished job, and the watchdog stays quiet
  task automatic test_cq_full();
    int qm[MaxUsers] = '{2, 2, 0, 0, 0, 0, 0, 0};
    lup_job_desc first = make_job(2, 1, 5, 12, 0, qm);
    lup_job_desc second = make_job(2, 1, 5, 12, 0, qm);
    lup_plant plant = draw(first, 19);
    lup_sb_job job;
    logic [31:0] value;
    plant.build(first, mem_cfg.mem);
    engine_init(WdogQuiet);
    u_apb.write_ok(RegIrqEnable, 32'((1 << IrqDone) | (1 << IrqHalt) | (1 << IrqWdog)));
    u_apb.write_ok(RegCqHead, 32'd2);
    submit(first, plant, job);
    submit_drawn(second, 20, job);
    doorbell();

    while (!irq) @(negedge clk);
    u_apb.write_ok(RegIrqStatus, 32'(1 << IrqDone));
    reg_check(RegCqTail, 32'd1, '1, "CQ_TAIL with the ring full");
    void'(sb.check_completion(0));
    repeat (4 * WdogQuiet) @(negedge clk);
    u_apb.read_ok(RegStatus, value);
    expect_true(value[StatusCqFull] && !value[StatusHung] && value[StatusBusy], $sformatf(
                "STATUS 0x%08x with the ring full", value));
    reg_check(RegIrqStatus, 32'h0, '1, "IRQ_STATUS with the ring full");

    u_apb.write_ok(RegCqHead, 32'd3);
    while (!irq) @(negedge clk);
    u_apb.write_ok(RegIrqStatus, 32'(1 << IrqDone));
    reg_check(RegCqTail, 32'd2, '1, "CQ_TAIL after room was made");
    void'(sb.check_completion(1));
    cq_head = 2;
    u_apb.write_ok(RegCqHead, 32'd2);
    check_idle(job, 1);
  endtask

  // The watchdog has expired on held reads. The reads resume, the job in flight ends with a
  // timeout, and the engine stays halted with both interrupts cleared.
  task automatic release_wdog_stall();
    logic [31:0] value;
    u_apb.read_ok(RegIrqStatus, value);
    expect_true(value[IrqWdog], $sformatf("IRQ_STATUS 0x%08x, watchdog bit clear", value));
    u_apb.read_ok(RegStatus, value);
    expect_true(value[StatusHung] && !value[CtrlEnable], $sformatf("STATUS 0x%08x when hung", value
                ));
    u_apb.write_ok(RegIrqStatus, 32'(1 << IrqWdog));
    repeat (2) @(posedge clk);
    mem_cfg.stall_read_data = 1'b0;
    drain(1);
    reg_check(RegHaltCause, 32'd4, 32'hff, "HALT_CAUSE after the watchdog");
    u_apb.read_ok(RegStatus, value);
    expect_true(!value[StatusHung] && value[StatusHalted] && !value[StatusBusy], $sformatf(
                "STATUS 0x%08x after the timeout", value));
    u_apb.read_ok(RegIrqStatus, value);
    expect_true(value[IrqHalt], $sformatf("IRQ_STATUS 0x%08x, halt bit clear", value));
    u_apb.write_ok(RegIrqStatus, 32'(1 << IrqHalt));
  endtask

  // reads stall until the watchdog expires, then resume; the job times out
  task automatic test_wdog_stall();
    int qm[MaxUsers] = '{4, 4, 0, 0, 0, 0, 0, 0};
    lup_job_desc desc = make_job(2, 4, 5, 96, 0, qm);
    lup_plant plant = draw(desc, 21);
    lup_sb_job job;
    plant.build(desc, mem_cfg.mem);
    engine_init(WdogQuiet);
    u_apb.write_ok(RegIrqEnable, 32'((1 << IrqDone) | (1 << IrqHalt) | (1 << IrqWdog)));
    submit(desc, null, job, JobTimeout);
    doorbell();
    while (mem_cfg.read_bursts < 4) @(negedge clk);
    mem_cfg.stall_read_data = 1'b1;
    while (!irq) @(negedge clk);
    release_wdog_stall();

    // the engine runs again after a restart
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
    desc  = make_job(2, 1, 5, 24, 0, qm);
    submit_drawn(desc, 22, job);
    doorbell();
    drain(1);
  endtask

  // register reset values, decoding and access rules
  task automatic test_regs();
    logic [31:0] value;
    logic slverr;
    reg_check(RegId, IdValue, '1, "ID");
    reg_check(RegBuild, build_value(), '1, "BUILD");
    foreach (ZeroAtReset[i])
      reg_check(ZeroAtReset[i], 32'h0, '1, $sformatf("register 0x%03x", ZeroAtReset[i]));

    // unmapped addresses
    u_apb.read(12'h05c, value, slverr);
    expect_true(slverr && value == 0, "read of 0x05c did not fail with zero data");
    u_apb.write(12'hffc, 32'hffff_ffff, slverr);
    expect_true(slverr, "write of 0xffc did not fail");

    // read-only, reserved bits and byte strobes
    u_apb.write_ok(RegId, 32'h0);
    reg_check(RegId, IdValue, '1, "ID after a write");
    u_apb.write_ok(RegSqBaseLo, 32'hffff_ffff);
    reg_check(RegSqBaseLo, 32'hffff_ff80, '1, "SQ_BASE_LO low bits");
    u_apb.write_ok(RegCqBaseLo, 32'hffff_ffff);
    reg_check(RegCqBaseLo, 32'hffff_ffe0, '1, "CQ_BASE_LO low bits");
    u_apb.write_ok(RegSqBaseHi, 32'hffff_ffff);
    reg_check(RegSqBaseHi, 32'h0000_ffff, '1, "SQ_BASE_HI upper bits");
    u_apb.write(RegWdogLimit, 32'h1234_5678, slverr, 4'b0101);
    reg_check(RegWdogLimit, 32'h0034_0078, '1, "WDOG_LIMIT after a strobed write");
    u_apb.write_ok(RegSqTail, 32'hffff_ffff);
    reg_check(RegSqTail, 32'h0000_003f, '1, "SQ_TAIL width");
    u_apb.write_ok(RegSqTail, 32'h0);
    reg_check(RegIrqStatus, 32'h0, '1, "IRQ_STATUS");

    // locked while enabled
    u_apb.write_ok(RegSqBaseLo, 32'h0);
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlEnable));
    u_apb.write_ok(RegSqBaseLo, 32'h0001_0000);
    reg_check(RegSqBaseLo, 32'h0, '1, "SQ_BASE_LO written while enabled");
    u_apb.write_ok(RegSqHead, 32'h5);
    reg_check(RegSqHead, 32'h0, '1, "SQ_HEAD written while enabled");
    u_apb.write_ok(RegCtrl, 32'(1 << CtrlAbort));
    u_apb.read_ok(RegStatus, value);
    expect_true(!value[CtrlEnable] && value[StatusHalted], $sformatf(
                "STATUS 0x%08x after an idle abort", value));
    reg_check(RegHaltCause, 32'd1, 32'hff, "HALT_CAUSE after an idle abort");
    expect_true(!irq, "irq high after an idle abort");
    u_apb.write_ok(RegSqHead, 32'h5);
    reg_check(RegSqHead, 32'h5, '1, "SQ_HEAD written while halted and idle");
  endtask

  `include "tb_race_tests.svh"
  `include "tb_random_test.svh"
  `include "tb_overlap_tests.svh"
  `include "tb_l16_tests.svh"
  `include "tb_irc_tests.svh"
  `include "tb_halt_tests.svh"
  `include "tb_cs_tests.svh"
  `include "tb_reset_tests.svh"
  `include "tb_cs_edge_tests.svh"
  `include "tb_soft_tests.svh"
  `include "tb_regs_edge_tests.svh"
  `include "tb_soft_edge_tests.svh"
  `include "tb_wdog_tests.svh"
  `include "tb_unresolved_tests.svh"

  // One process per test. Verilator compiles the tasks that a process calls into that
  // process's own function, and one process holding every test is too large for the
  // C++ compiler to optimize.
  bit known_tests[string];
  bit test_started = 1'b0;
  bit test_finished = 1'b0;

`define LUP_TB_TEST(name) \
  initial begin \
    known_tests[`"name`"] = 1'b1; \
    wait (test_started); \
    if (test_name == `"name`") begin \
      test_``name(); \
      test_finished = 1'b1; \
    end \
  end

  `LUP_TB_TEST(e2e_small)
  `LUP_TB_TEST(fr2_carrier)
  `LUP_TB_TEST(fr1_carrier)
  `LUP_TB_TEST(one_rb)
  `LUP_TB_TEST(stride15_idle)
  `LUP_TB_TEST(beamspace_small)
  `LUP_TB_TEST(gating)
  `LUP_TB_TEST(two_jobs)
  `LUP_TB_TEST(rank_deficient)
  `LUP_TB_TEST(desc_errors)
  `LUP_TB_TEST(read_error)
  `LUP_TB_TEST(write_error)
  `LUP_TB_TEST(abort)
  `LUP_TB_TEST(reset_traffic)
  `LUP_TB_TEST(cq_full)
  `LUP_TB_TEST(wdog_stall)
  `LUP_TB_TEST(regs)
  `LUP_TB_TEST(reset_sweep)
  `LUP_TB_TEST(w1c_race)
  `LUP_TB_TEST(ring_full)
  `LUP_TB_TEST(abort_idle)
  `LUP_TB_TEST(abort_cpl)
  `LUP_TB_TEST(cpl_write_error)
  `LUP_TB_TEST(desc_read_error)
  `LUP_TB_TEST(wdog_limits)
  `LUP_TB_TEST(stride_backpressure)
  `LUP_TB_TEST(read_error_prefetch)
  `LUP_TB_TEST(fft_full_scale)
  `LUP_TB_TEST(llr_overlap_jobs)
  `LUP_TB_TEST(desc_bounds)
  `LUP_TB_TEST(write_error_all)
  `LUP_TB_TEST(regs_running)
  `LUP_TB_TEST(random)
  `LUP_TB_TEST(overlap_halves)
  `LUP_TB_TEST(cpl_backpressure)
  `LUP_TB_TEST(aw_waits_w)
  `LUP_TB_TEST(cpl_error_fetch)

  // tests of the 16-layer build
  `LUP_TB_TEST(l16_carrier)
  `LUP_TB_TEST(l16_users)
  `LUP_TB_TEST(l16_ring_4k)
  `LUP_TB_TEST(l16_rank_deficient)
  `LUP_TB_TEST(l16_one_rb)
  `LUP_TB_TEST(l16_desc_errors)
  `LUP_TB_TEST(l16_regs)
  `LUP_TB_TEST(l16_read_write_errors)
  `LUP_TB_TEST(l16_k0_budget)

  // tests of interference-rejection combining
  `LUP_TB_TEST(irc_carrier)
  `LUP_TB_TEST(irc_limits)
  `LUP_TB_TEST(irc_rank_deficient)
  `LUP_TB_TEST(irc_stride_backpressure)
  `LUP_TB_TEST(irc_read_error)
  `LUP_TB_TEST(irc_desc_checks)
  `LUP_TB_TEST(irc_statistics)
  `LUP_TB_TEST(irc_llr_saturations)

  // tests of channel sets
  `LUP_TB_TEST(cs_carrier)
  `LUP_TB_TEST(cs_segment_budget)
  `LUP_TB_TEST(cs_desc_checks)
  `LUP_TB_TEST(cs_short_sets)
  `LUP_TB_TEST(cs_partial_pair)
  `LUP_TB_TEST(cs_stride_backpressure)
  `LUP_TB_TEST(cs_read_error)
  `LUP_TB_TEST(cs_abort)
  `LUP_TB_TEST(cs_irc)
  `LUP_TB_TEST(cs_rank_deficient)
  `LUP_TB_TEST(ring_base_enable)
  `LUP_TB_TEST(wdog_drop)
  `LUP_TB_TEST(l16_cpl_error_odd)
  `LUP_TB_TEST(l16_wdog_matrix)
  `LUP_TB_TEST(reset_write_bursts)
  `LUP_TB_TEST(cs_region_bound)
  `LUP_TB_TEST(cs_partial_sets)
  `LUP_TB_TEST(cs_wdog_restart)
  `LUP_TB_TEST(abort_idle_status)
  `LUP_TB_TEST(reset_hole)

  // tests of soft input
  `LUP_TB_TEST(soft_desc_checks)
  `LUP_TB_TEST(soft_small)
  `LUP_TB_TEST(soft_carrier)
  `LUP_TB_TEST(soft_shapes)
  `LUP_TB_TEST(soft_limits)
  `LUP_TB_TEST(soft_floored)
  `LUP_TB_TEST(soft_errors)
  `LUP_TB_TEST(soft_abort_wdog)
  `LUP_TB_TEST(soft_traffic)
  `LUP_TB_TEST(soft_zero_npi)
  `LUP_TB_TEST(soft_back_to_back)
  `LUP_TB_TEST(soft_decoded_users)
  `LUP_TB_TEST(soft_header_kill)
  `LUP_TB_TEST(soft_check_edges)
  `LUP_TB_TEST(soft_every_symbol)
  `LUP_TB_TEST(soft_check_timing)
  `LUP_TB_TEST(soft_cancel_saturation)
  `LUP_TB_TEST(soft_header_race)

  // register corners
  `LUP_TB_TEST(regs_fields)
  `LUP_TB_TEST(cpl_reg_timing)
  `LUP_TB_TEST(sq_head_timing)
  `LUP_TB_TEST(irq_bits)
  `LUP_TB_TEST(w1c_halt_race)
  `LUP_TB_TEST(halt_cause_order)
  `LUP_TB_TEST(ctrl_timing)
  `LUP_TB_TEST(doorbell_race)
  `LUP_TB_TEST(halt_cause_race)
  `LUP_TB_TEST(cq_full_race)
  `LUP_TB_TEST(cq_hold_wdog)
  `LUP_TB_TEST(status_fields)
  `LUP_TB_TEST(enable_at_halt)
  `LUP_TB_TEST(wdog_rule)

  // errors at chosen LLR chunks
  `LUP_TB_TEST(write_error_bursts)

  // users that the format does not resolve
  `LUP_TB_TEST(unresolved_pair)
  `LUP_TB_TEST(soft_unresolved_pair)

`undef LUP_TB_TEST

  // reset, test selection and verdict

  initial begin
    int unsigned timeout_arg;
    // an edge, so that the flops reset from any start state
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    cycle = 0;
    checks = 0;
    failures = 0;
    jobs_built = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "e2e_small";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    mem_cfg = new(longint'(seed));
    sb = new(mem_cfg, Fr1Build);
    sb.model.soft_build = BuildCfg.has_soft_input;
    if (!$value$plusargs("dump=%s", sb.dump_prefix)) sb.dump_prefix = "";
    case (test_name)
      "fr2_carrier": timeout_cycles = 400000;
      "fr1_carrier": timeout_cycles = 1000000;
      "irc_carrier": timeout_cycles = Fr1Build ? 1000000 : 400000;
      "cs_carrier": timeout_cycles = Fr1Build ? 1000000 : 400000;
      "soft_carrier": timeout_cycles = Fr1Build ? 1000000 : 400000;
      "random": timeout_cycles = 3000000;
      default: timeout_cycles = 200000;
    endcase
    if ($value$plusargs("timeout=%d", timeout_arg)) timeout_cycles = longint'(timeout_arg);

    // reset changes at the falling edge, away from the flops' sampling edge
    u_mem.cfg = mem_cfg;
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    repeat (ResetCycles) @(posedge clk);

    if (!known_tests.exists(test_name)) $fatal(1, "unknown test %s", test_name);
    test_started = 1'b1;
    wait (test_finished);

    // verdict
    mem_cfg.report.summary();
    expect_true(sb.pending.size() == 0, $sformatf("%0d jobs never completed", sb.pending.size()));
    if (test_name != "regs") expect_true(sb.jobs_checked > 0, "no job was checked");
    if (sb.ok_jobs > 0) expect_true(sb.llr_bytes_checked > 0, "no LLR was checked");
    expect_true(u_mem.open_bursts() == 0, $sformatf("%0d bursts left open", u_mem.open_bursts()));
    expect_true(u_mem.read_exokay_every == 0 || u_mem.read_exokay_sent > 0,
                "EXOKAY beats were asked for and none was sent");
    expect_true(port_errors == 0, $sformatf("%0d port rule errors", port_errors));
    $display(
        "%s: %0d checks, %0d failed, %0d bench errors, %0d APB errors, %0d jobs, %0d LLR bytes",
        test_name, checks, failures, mem_cfg.report.errors, u_apb.errors, sb.jobs_checked,
        sb.llr_bytes_checked);
    if (failures == 0 && mem_cfg.report.errors == 0 && u_apb.errors == 0 && checks > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED");
    end
  end

  // cycle watchdog
  initial begin
    wait (timeout_cycles != 0);
    while (cycle < timeout_cycles) @(posedge clk);
    $fatal(1, "%s: watchdog expired after %0d cycles", test_name, timeout_cycles);
  end

  irq_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq));

endmodule
