`timescale 1ns / 1ps

module tb;
  import lup_pkg::*;
  import lup_je_tb_pkg::*;

  parameter bit Fr1 = 1'b0;
  parameter bit L16 = 1'b0;
  parameter bit Soft = 1'b1;

  // the bench's own build with the soft-input option as chosen
  function automatic cfg_t with_soft_input(input cfg_t base, input bit option);
    base.has_soft_input = option;
    return base;
  endfunction

  localparam cfg_t Cfg = with_soft_input(L16 ? CfgL16 : Fr1 ? CfgFr1 : CfgFr2, Soft);

  // build figures of the interface specification
  localparam int unsigned MaxU = L16 ? 16 : 8;
  localparam int unsigned DescSize = L16 ? 256 : 128;
  localparam int unsigned Beats = DescSize / 128;
  localparam logic [31:0] SqLoMask = ~(DescSize - 1);
  localparam int unsigned NumStats = Bpus + 3;
  localparam longint unsigned AddrLimit = 64'd1 << 48;

  // register offsets of the interface specification
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegBuild = 12'h004;
  localparam logic [11:0] RegCtrl = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00c;
  localparam logic [11:0] RegIrqStatus = 12'h010;
  localparam logic [11:0] RegIrqEnable = 12'h014;
  localparam logic [11:0] RegHaltCause = 12'h018;
  localparam logic [11:0] RegWdogLimit = 12'h01c;
  localparam logic [11:0] RegSqBaseLo = 12'h020;
  localparam logic [11:0] RegSqBaseHi = 12'h024;
  localparam logic [11:0] RegSqTail = 12'h028;
  localparam logic [11:0] RegSqHead = 12'h02c;
  localparam logic [11:0] RegCqBaseLo = 12'h030;
  localparam logic [11:0] RegCqBaseHi = 12'h034;
  localparam logic [11:0] RegCqHead = 12'h038;
  localparam logic [11:0] RegCqTail = 12'h03c;
  localparam logic [11:0] RegLastStatus = 12'h040;
  localparam logic [11:0] RegLastSaturations = 12'h044;
  localparam logic [11:0] RegLastFloors = 12'h048;
  localparam logic [11:0] RegLastGated = 12'h04c;
  localparam logic [11:0] RegLastSequence = 12'h050;
  localparam logic [11:0] RegLastCookieLo = 12'h054;
  localparam logic [11:0] RegLastCookieHi = 12'h058;

  // block "LUP", version 1.0
  localparam logic [31:0] IdValue = {"LUP", 4'd1, 4'd3};
  localparam logic [31:0] BuildValue = (Fr1 ? 32'h1 : 32'h6) | 32'h18 | (Soft ? 32'h20 : 32'h0) |
      (32'd16 << 8) | (32'd64 << 16) | (32'(MaxU) << 24);

  localparam logic [31:0] StEnabled = 32'h01;
  localparam logic [31:0] StBusy = 32'h02;
  localparam logic [31:0] StStopping = 32'h04;
  localparam logic [31:0] StHalted = 32'h08;
  localparam logic [31:0] StHung = 32'h10;
  localparam logic [31:0] StCqFull = 32'h20;
  localparam logic [31:0] IrqDone = 32'h1;
  localparam logic [31:0] IrqHalt = 32'h2;
  localparam logic [31:0] IrqWdog = 32'h4;

  localparam longint unsigned SqBase = 64'h0000_1234_5678_0000;
  localparam longint unsigned CqBase = 64'h0000_0abc_0000_0800;

  logic                             clk;
  logic                             rst_n;

  apb_req_t                         apb_req;
  apb_rsp_t                         apb_rsp;
  logic                             irq;
  logic                             desc_req_valid;
  logic                             desc_req_ready;
  addr_t                            desc_req_addr;
  logic                             desc_req_header;
  logic                             desc_rsp_valid;
  logic           [RdDataWidth-1:0] desc_rsp_data;
  logic                             desc_rsp_err;
  logic                             desc_rsp_last;
  job_ctx_array_t                   job_ctx;
  job_start_t                       job_start;
  logic           [      Slots-1:0] kill;
  logic           [      Slots-1:0] rd_busy;
  logic           [      Slots-1:0] rd_err;
  logic           [      Slots-1:0] feeder_busy;
  logic           [      Slots-1:0] bpu_busy;
  logic           [      Slots-1:0] ipu_busy;
  logic           [      Slots-1:0] wr_eoj;
  logic           [      Slots-1:0] wr_idle;
  logic           [      Slots-1:0] wr_err;
  logic                             cpl_req_valid;
  logic                             cpl_req_ready;
  cpl_req_t                         cpl_req;
  logic                             cpl_rsp_valid;
  logic                             cpl_rsp_err;
  logic                             act_rd;
  logic                             act_wr;
  logic                             act_frame;
  stat_inc_t      [   NumStats-1:0] stats;

  // Pulses that a sweep places on the read, write and frame activity inputs and on the read
  // errors, and a read pulse with every descriptor and header beat while desc_act is set, which
  // the read DMA raises in the cycle of the beat.
  logic           [            2:0] act_probe = '0;
  logic           [      Slots-1:0] rd_err_probe = '0;
  bit                               desc_act = 1'b0;
  logic                             act_desc = 1'b0;

  lup_job_engine #(
    .Cfg      (Cfg),
    .NumStats (NumStats),
    .apb_req_t(apb_req_t),
    .apb_rsp_t(apb_rsp_t)
  ) dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .apb_req_i        (apb_req),
    .apb_rsp_o        (apb_rsp),
    .irq_o            (irq),
    .desc_req_valid_o (desc_req_valid),
    .desc_req_ready_i (desc_req_ready),
    .desc_req_addr_o  (desc_req_addr),
    .desc_req_header_o(desc_req_header),
    .desc_rsp_valid_i (desc_rsp_valid),
    .desc_rsp_data_i  (desc_rsp_data),
    .desc_rsp_err_i   (desc_rsp_err),
    .desc_rsp_last_i  (desc_rsp_last),
    .job_ctx_o        (job_ctx),
    .job_start_o      (job_start),
    .kill_o           (kill),
    .rd_busy_i        (rd_busy),
    .rd_err_i         (rd_err | rd_err_probe),
    .feeder_busy_i    (feeder_busy),
    .bpu_busy_i       (bpu_busy),
    .ipu_busy_i       (ipu_busy),
    .wr_eoj_i         (wr_eoj),
    .wr_idle_i        (wr_idle),
    .wr_err_i         (wr_err),
    .cpl_req_valid_o  (cpl_req_valid),
    .cpl_req_ready_i  (cpl_req_ready),
    .cpl_req_o        (cpl_req),
    .cpl_rsp_valid_i  (cpl_rsp_valid),
    .cpl_rsp_err_i    (cpl_rsp_err),
    .act_rd_i         (act_rd || act_probe[0] || act_desc),
    .act_wr_i         (act_wr || act_probe[1]),
    .act_frame_i      (act_frame || act_probe[2]),
    .stats_i          (stats)
  );

  // ring address unit alone, its base changed at any cycle
  addr_t                    probe_base;
  logic  [RingIdxWidth-1:0] probe_index;
  addr_t                    probe_addr;
  logic                     probe_settled;

  lup_job_engine_ring_addr #(
    .EntryBytes(DescSize)
  ) u_ring_probe (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .base_i   (probe_base),
    .index_i  (probe_index),
    .addr_o   (probe_addr),
    .settled_o(probe_settled)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int errors = 0;

  task automatic fail(input string msg);
    errors++;
    $error("%s", msg);
  endtask

  task automatic expect_eq(input string what, input longint unsigned got,
                           input longint unsigned exp);
    if (got !== exp) begin
      fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, got, exp));
    end
  endtask

  // descriptor rules of the build
  typedef desc_rules#(
    .L16 (L16),
    .Soft(Soft),
    .Fr1 (Fr1)
  ) rules;

  function automatic header_t make_header(input desc_t d);
    header_t h = '0;
    for (int u = 0; u < d.users && u < MaxU; u++) h[16*u+:16] = 16'($urandom_range(256, 65535));
    return h;
  endfunction

  function automatic desc_t random_desc(input longint unsigned cookie);
    desc_t d;
    int unsigned qs[4] = '{2, 4, 6, 8};
    longint unsigned next;
    d.users = 1 + $urandom_range(0, MaxU - 1);
    d.symbols = 1 + $urandom_range(0, 12);
    d.stride = $urandom_range(0, 1) ? 5 : 15;
    d.mode = Fr1 ? 0 : $urandom_range(0, 1);
    d.nsc = 12 * (1 + $urandom_range(0, 274));
    d.interference = 0;
    d.options = 0;
    d.noise = $urandom;
    d.thr_data = $urandom_range(0, 65535);
    d.thr_matrix = $urandom_range(0, 65535);
    d.h_base = {$urandom_range(0, 32'h7fff), $urandom} & 64'h0000_7fff_ffff_ff80;
    d.y_base = {$urandom_range(0, 32'h7fff), $urandom} & 64'h0000_7fff_ffff_ff80;
    d.y_pitch = longint'(d.nsc) * 256 + 128 * $urandom_range(0, 8);
    d.cookie = cookie;
    d.bits = 0;
    d.reserved34 = '0;
    d.set_starts = '0;
    d.reserved_c0 = '0;
    d.prior_base = 0;
    next = {$urandom_range(0, 32'h3fff), $urandom};
    for (int u = 0; u < MaxU; u++) begin
      d.llr[u] = {$urandom, $urandom};
      if (u < d.users) begin
        d.bits |= longint'(qs[$urandom_range(0, 3)]) << (4 * u);
        d.llr[u] = next + $urandom_range(0, 100);
        next = d.llr[u] + rules::llr_len(d, u);
      end
    end
    return d;
  endfunction

  // job behaviour of the unit stubs, chosen by cookie
  typedef struct {
    int unsigned duration;
    bit          read_error;
    bit          write_error;
    bit          stall;
    bit          ignore_kill;
    bit          flood;
    bit          quiet;
  } behaviour_t;

  desc_t             ring                  [64];
  behaviour_t        behaviour             [longint unsigned];
  desc_t             by_cookie             [longint unsigned];
  logic        [3:0] desc_fault            [longint unsigned];
  bit                cpl_fault_next = 1'b0;
  int unsigned       ready_percent = 70;
  int unsigned       cpl_latency = 0;

  // Responses held back until a case sets their cycle, and a fixed gap between the beats of a
  // descriptor (0 draws it). They have no initial value, so that the random draws of the other
  // cases stay as they were.
  bit                desc_hold;
  bit                cpl_hold;
  int unsigned       desc_beat_gap;

  // expected completion entries, in order
  typedef struct {
    longint unsigned cookie;
    int unsigned     status;
    int unsigned     detail;
    int unsigned     index;
  } expect_t;

  expect_t     expected            [$];
  int unsigned sequence_number = 0;
  int unsigned cq_tail_model = 0;
  int unsigned completions = 0;
  int unsigned stat_sum            [longint unsigned][3];

  // APB requester, driven at the falling edge
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    @(negedge clk);
    apb_transfer(write, addr, wdata, strb, rdata, err);
  endtask

  // one transfer from a falling edge, the bus idle at the falling edge after it
  task automatic apb_transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                              input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    apb_setup(write, addr, wdata, strb);
    #0.2;
    apb_complete(rdata, err);
  endtask

  // setup phase, then penable at the next falling edge
  task automatic apb_setup(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                           input logic [3:0] strb);
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite = write;
    apb_req.paddr = addr;
    apb_req.pwdata = wdata;
    apb_req.pstrb = write ? strb : 4'h0;
    @(negedge clk);
    apb_req.penable = 1'b1;
  endtask

  // wait for pready, then idle at the falling edge after it
  task automatic apb_complete(output logic [31:0] rdata, output logic err);
    while (!apb_rsp.pready) begin
      @(negedge clk);
      #0.2;
    end
    rdata = apb_rsp.prdata;
    err   = apb_rsp.pslverr;
    @(negedge clk);
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data,
                    input logic [3:0] strb = 4'hf);
    logic [31:0] unused_data;
    logic        err;
    apb(1'b1, addr, data, strb, unused_data, err);
    if (err) fail($sformatf("write of 0x%03h answered with an error", addr));
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data);
    logic err;
    apb(1'b0, addr, '0, '0, data, err);
    if (err) fail($sformatf("read of 0x%03h answered with an error", addr));
  endtask

  task automatic check_reg(input logic [11:0] addr, input logic [31:0] exp,
                           input logic [31:0] mask = '1);
    logic [31:0] data;
    rd(addr, data);
    expect_eq($sformatf("register 0x%03h", addr), data & mask, exp & mask);
  endtask

  // descriptor responder with random ready, latency and per-address errors
  typedef struct {
    longint unsigned addr;
    int unsigned     due;
    bit              header;
  } fetch_t;

  // prior headers by address, with their faults, extra latencies and reads
  header_t         header_mem          [longint unsigned];
  bit              header_fault        [longint unsigned];
  int unsigned     header_delay        [longint unsigned];
  int unsigned     header_reads        [longint unsigned];
  bit              rsp_header = 1'b0;

  fetch_t          fetches             [$];
  int unsigned     cycle = 0;
  int unsigned     beat = 0;
  longint unsigned sq_base = SqBase;
  longint unsigned cq_base = CqBase;
  longint unsigned last_fetch_addr = 0;

  // the beats of a descriptor follow each other with random gaps, the last
  // one flagged
  always @(negedge clk) begin
    cycle++;
    desc_rsp_valid = 1'b0;
    desc_rsp_err   = 1'b0;
    desc_rsp_last  = 1'b0;
    rsp_header     = 1'b0;
    // a reset drops every read still outstanding
    if (!rst_n) begin
      fetches.delete();
      beat = 0;
    end
    desc_req_ready = ($urandom_range(1, 100) <= ready_percent);
    if (desc_req_valid && desc_req_ready) begin
      automatic longint unsigned a = 64'(desc_req_addr);
      automatic int unsigned extra = 0;
      if (desc_req_header) begin
        header_reads[a] = header_reads.exists(a) ? header_reads[a] + 1 : 1;
        if (header_delay.exists(a)) extra = header_delay[a];
        if (!Soft) fail("header read in a build without soft input");
      end
      fetches.push_back('{addr: a, due: cycle + $urandom_range(2, 40) + extra,
                        header: desc_req_header});
    end
    if (!desc_hold && fetches.size() != 0 && fetches[0].due <= cycle && fetches[0].header) begin
      automatic fetch_t f = fetches.pop_front();
      expect_eq("prior header alignment", f.addr % 128, 0);
      expect_eq("no header read amid a descriptor's beats", beat, 0);
      desc_rsp_valid = 1'b1;
      desc_rsp_data  = header_mem.exists(f.addr) ? header_mem[f.addr] : '0;
      desc_rsp_err   = header_fault.exists(f.addr);
      desc_rsp_last  = 1'b1;
      rsp_header     = 1'b1;
    end else if (!desc_hold && fetches.size() != 0 && fetches[0].due <= cycle) begin
      automatic fetch_t f = fetches[0];
      automatic int unsigned index = int'((f.addr - sq_base) / DescSize) % 64;
      automatic logic [DescSize*8-1:0] bytes = rules::pack(ring[index]);
      if (beat == 0) begin
        expect_eq("descriptor address", f.addr, sq_base + DescSize * index);
        last_fetch_addr = f.addr;
      end
      desc_rsp_valid = 1'b1;
      desc_rsp_data  = bytes[beat*RdDataWidth+:RdDataWidth];
      desc_rsp_err   = desc_fault.exists(f.addr) && desc_fault[f.addr][beat];
      desc_rsp_last  = (beat == Beats - 1);
      if (desc_rsp_last) begin
        void'(fetches.pop_front());
        beat = 0;
      end else begin
        beat++;
        fetches[0].due = cycle + (desc_beat_gap != 0 ? desc_beat_gap : $urandom_range(1, 3));
      end
    end
    act_desc = desc_act && desc_rsp_valid;
  end

  // a descriptor burst stays within its 4 KB page, and a prior header is one beat
  desc_in_page_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_req_valid |->
        (64'(desc_req_addr) % 4096) + (desc_req_header ? PriorHeaderBytes : DescSize) <= 4096)
  else begin
    errors++;
    $error("descriptor request at 0x%0h crosses a 4 KB boundary", desc_req_addr);
  end

  // completion responder
  typedef struct {
    bit          err;
    int unsigned due;
  } write_t;

  write_t cpl_writes[$];

  always @(negedge clk) begin
    cpl_rsp_valid = 1'b0;
    cpl_rsp_err   = 1'b0;
    cpl_req_ready = ($urandom_range(1, 100) <= ready_percent);
    if (cpl_req_valid && cpl_req_ready) begin
      check_entry(cpl_req);
      cpl_writes.push_back('{err: cpl_fault_next,
                           due: cycle + (cpl_latency != 0 ? cpl_latency : $urandom_range(1, 30))});
      cpl_fault_next = 1'b0;
    end
    if (cpl_writes.size() != 0 && cpl_writes[0].due <= cycle && !cpl_hold) begin
      automatic write_t w = cpl_writes.pop_front();
      cpl_rsp_valid = 1'b1;
      cpl_rsp_err   = w.err;
      if (!w.err) begin
        cq_tail_model = (cq_tail_model + 1) % 64;
        completions++;
      end
    end
  end

  task automatic check_entry(input cpl_req_t req);
    expect_t e;
    logic [255:0] b = req.data;
    expect_eq("completion address", 64'(req.addr), cq_base + 32 * cq_tail_model);
    if (expected.size() == 0) begin
      fail("completion entry without a submitted job");
      return;
    end
    e = expected.pop_front();
    expect_eq("entry cookie", b[63:0], e.cookie);
    expect_eq("entry status", b[71:64], e.status);
    expect_eq("entry detail", b[79:72], e.detail);
    expect_eq("entry index", b[87:80], e.index);
    expect_eq("entry byte 0x0b", b[95:88], 0);
    expect_eq("entry sequence", b[223:192], sequence_number);
    expect_eq("entry word 0x1c", b[255:224], 0);
    if (e.status == 1) begin
      expect_eq("entry saturations", b[127:96], 0);
      expect_eq("entry floors", b[159:128], 0);
      expect_eq("entry gated", b[191:160], 0);
    end else if (stat_sum.exists(e.cookie)) begin
      expect_eq("entry saturations", b[127:96], stat_sum[e.cookie][0]);
      expect_eq("entry floors", b[159:128], stat_sum[e.cookie][1]);
      expect_eq("entry gated", b[191:160], stat_sum[e.cookie][2]);
    end else begin
      expect_eq("entry saturations of a job never started", b[127:96], 0);
      expect_eq("entry floors of a job never started", b[159:128], 0);
      expect_eq("entry gated of a job never started", b[191:160], 0);
    end
    sequence_number++;
  endtask

  // unit stubs, one job per slot
  typedef struct {
    bit              active;
    bit              start_pending;
    int unsigned     t;
    int              kill_at;
    longint unsigned cookie;
    behaviour_t      b;
  } unit_job_t;

  unit_job_t jobs[Slots];
  int unsigned submitted_before[longint unsigned];
  int unsigned ring_index[longint unsigned];
  int unsigned submitted = 0;

  function automatic int unsigned sat_add(input int unsigned a, input int unsigned b);
    longint unsigned s = longint'(a) + b;
    return (s > 64'hffff_ffff) ? 32'hffff_ffff : s[31:0];
  endfunction

  bit started_users[int unsigned];
  bit started_interference[int unsigned];
  bit started_sets[int unsigned];

  task automatic check_context(input int s);
    job_ctx_t c = job_ctx[s];
    desc_t d;
    if (!by_cookie.exists(c.cookie)) begin
      fail($sformatf("job started with unknown cookie 0x%0h", c.cookie));
      return;
    end
    d = by_cookie[c.cookie];
    // descriptors with errors take their slot in turn as well
    expect_eq("start slot", s, submitted_before[c.cookie] % Slots);
    expect_eq("ctx valid", c.valid, 1);
    expect_eq("ctx descriptor index", c.desc_index, ring_index[c.cookie]);
    expect_eq("ctx users", c.users, d.users);
    expect_eq("ctx columns", c.columns, rules::columns_of(d));
    expect_eq("check code of a started job", rules::ref_check(d), 0);
    expect_eq("ctx symbols", c.nsym, d.symbols);
    expect_eq("ctx nsc", c.nsc, d.nsc);
    expect_eq("ctx groups", c.groups, rules::groups_of(d));
    expect_eq("ctx last mask", c.last_mask, (64'd1 << rules::tail_of(d)) - 1);
    expect_eq("ctx stride15", c.stride15, d.stride == 15);
    expect_eq("ctx beamspace", c.beamspace, d.mode);
    expect_eq("ctx noise", c.noise_var, d.noise);
    expect_eq("ctx data threshold", c.thr_data, d.thr_data);
    expect_eq("ctx matrix threshold", c.thr_matrix, d.thr_matrix);
    expect_eq("ctx h_base", c.h_base, d.h_base);
    expect_eq("ctx y_base", c.y_base, d.y_base);
    expect_eq("ctx y_pitch", c.y_pitch, d.y_pitch);
    expect_eq("ctx set starts", c.set_starts, rules::set_starts_of(d));
    expect_eq("ctx sets", c.sets, rules::sets_of(d));
    expect_eq("ctx set pitch", c.set_pitch, rules::set_pitch_of(d));
    for (int u = 0; u < d.users; u++) begin
      expect_eq($sformatf("ctx qm[%0d]", u), c.qm[u], rules::qm_of(d, u));
      expect_eq($sformatf("ctx llr_base[%0d]", u), c.llr_base[u], d.llr[u]);
    end
    for (int u = d.users; u < MaxU; u++) begin
      expect_eq($sformatf("ctx qm[%0d] of an inactive user", u), c.qm[u], 0);
    end
    expect_eq("ctx soft input", c.soft_input, rules::soft_of(d));
    expect_eq("ctx prior base", c.prior_base, d.prior_base);
    if (rules::soft_of(d)) begin
      expect_eq("header read before the start", header_reads.exists(d.prior_base), 1);
      expect_eq("header of a started job", rules::ref_header(d, header_mem[d.prior_base]), 0);
    end
    for (int col = 0; col < MaxU; col++) begin
      expect_eq($sformatf("ctx loading[%0d]", col), c.loading[col], rules::ref_loading(
                d, rules::soft_of(d) ? header_mem[d.prior_base] : '0, col));
    end
    started_users[d.users] = 1'b1;
    started_sets[rules::sets_of(d)] = 1'b1;
    if (d.interference != 0) started_interference[rules::columns_of(d)] = 1'b1;
  endtask

  always @(negedge clk) begin
    automatic longint unsigned cookie;
    if (!rst_n) begin
      rd_busy = '0;
      rd_err = '0;
      feeder_busy = '0;
      bpu_busy = '0;
      ipu_busy = '0;
      wr_eoj = '0;
      wr_idle = '1;
      wr_err = '0;
      act_rd = 1'b0;
      act_wr = 1'b0;
      act_frame = 1'b0;
      stats = '0;
      for (int s = 0; s < Slots; s++) begin
        jobs[s].active = 1'b0;
        jobs[s].start_pending = 1'b0;
      end
    end else begin
      rd_err = '0;
      act_rd = 1'b0;
      act_wr = 1'b0;
      act_frame = 1'b0;
      stats = '0;
      for (int s = 0; s < Slots; s++) begin
        // the stub reacts to job_start one cycle late, like a registered unit
        if (jobs[s].start_pending) begin
          jobs[s].start_pending = 1'b0;
          jobs[s].active = 1'b1;
          jobs[s].t = 0;
          jobs[s].kill_at = -1;
          jobs[s].cookie = job_ctx[s].cookie;
          jobs[s].b = behaviour.exists(jobs[s].cookie) ?
              behaviour[jobs[s].cookie] : '{duration: 100, default: '0};
          cookie = jobs[s].cookie;
          for (int k = 0; k < 3; k++) stat_sum[cookie][k] = 0;
          {rd_busy[s], feeder_busy[s], bpu_busy[s], ipu_busy[s]} = 4'hf;
          wr_eoj[s] = 1'b0;
          wr_idle[s] = 1'b0;
          wr_err[s] = 1'b0;
        end
        if (job_start.valid && job_start.slot == slot_t'(s)) begin
          if (jobs[s].active) fail("job_start for a slot whose job is still active");
          jobs[s].start_pending = 1'b1;
          check_context(s);
        end
        if (jobs[s].active) begin
          automatic unit_job_t j = jobs[s];
          automatic bit finish;
          j.t++;
          if (kill[s] && j.kill_at < 0 && !j.b.ignore_kill) j.kill_at = j.t;
          finish = (!j.b.stall && j.t >= j.b.duration) || (j.kill_at >= 0 && j.t >= j.kill_at + 3);
          if (j.b.read_error && j.t == j.b.duration / 3) rd_err[s] = 1'b1;
          if (j.b.write_error && j.t == j.b.duration / 2) wr_err[s] = 1'b1;
          if (!j.b.stall && !j.b.quiet && j.kill_at < 0) begin
            act_frame = act_frame || (j.t % 4 == 0);
            act_rd = act_rd || (j.t % 7 == 0);
          end
          if (!j.b.stall && j.t > 3 * j.b.duration / 4) rd_busy[s] = 1'b0;
          if (!j.b.stall && j.t > 7 * j.b.duration / 8) feeder_busy[s] = 1'b0;
          if (finish) begin
            {rd_busy[s], feeder_busy[s], bpu_busy[s], ipu_busy[s]} = 4'h0;
            wr_eoj[s] = 1'b1;
            wr_idle[s] = 1'b1;
            j.active = 1'b0;
          end else begin
            for (int k = 0; k < NumStats; k++) begin
              if (j.b.flood) begin
                stats[k].valid = 1'b1;
                stats[k].slot = slot_t'(s);
                stats[k].saturations = 16'hffff;
                stats[k].floors = 16'hfff0;
                stats[k].gated = 16'($urandom_range(0, 3));
                stat_sum[j.cookie][0] = sat_add(stat_sum[j.cookie][0], stats[k].saturations);
                stat_sum[j.cookie][1] = sat_add(stat_sum[j.cookie][1], stats[k].floors);
                stat_sum[j.cookie][2] = sat_add(stat_sum[j.cookie][2], stats[k].gated);
              end else if (!stats[k].valid && $urandom_range(0, 3) == 0) begin
                stats[k].valid = 1'b1;
                stats[k].slot = slot_t'(s);
                stats[k].saturations = $urandom_range(0, 3) == 0 ? 16'hffff : 16'($urandom);
                stats[k].floors = 16'($urandom_range(0, 5));
                stats[k].gated = 16'($urandom);
                stat_sum[j.cookie][0] = sat_add(stat_sum[j.cookie][0], stats[k].saturations);
                stat_sum[j.cookie][1] = sat_add(stat_sum[j.cookie][1], stats[k].floors);
                stat_sum[j.cookie][2] = sat_add(stat_sum[j.cookie][2], stats[k].gated);
              end
            end
          end
          jobs[s] = j;
        end
      end
    end
  end

  // submission helpers
  int unsigned     sq_tail_model = 0;
  longint unsigned next_cookie = 64'h5a00_0000_0000_0001;

  bit              auto_free = 1'b1;
  int unsigned     cq_head_written = 0;

  // software frees every written completion entry at once
  task automatic free_entries();
    if (auto_free && cq_head_written != cq_tail_model) begin
      cq_head_written = cq_tail_model;
      wr(RegCqHead, cq_head_written);
    end
  endtask

  task automatic submit(input desc_t d, input behaviour_t b, input bit expect_entry = 1'b1,
                        input int unsigned status = 0);
    int unsigned code = rules::ref_check(d);
    logic [31:0] head;
    if (code == 0 && rules::soft_of(d)) begin
      if (!header_mem.exists(d.prior_base)) header_mem[d.prior_base] = make_header(d);
      if (header_fault.exists(d.prior_base)) begin
        status = 2;
      end else begin
        code = rules::ref_header(d, header_mem[d.prior_base]);
      end
    end
    rd(RegSqHead, head);
    while ((sq_tail_model + 1) % 64 == head) begin
      free_entries();
      repeat (20) @(negedge clk);
      rd(RegSqHead, head);
    end
    ring[sq_tail_model] = d;
    submitted_before[d.cookie] = submitted++;
    ring_index[d.cookie] = sq_tail_model;
    by_cookie[d.cookie] = d;
    behaviour[d.cookie] = b;
    if (expect_entry) begin
      expected.push_back('{cookie: d.cookie, status: (code != 0) ? 1 : status, detail: code,
                         index: sq_tail_model});
    end
    sq_tail_model = (sq_tail_model + 1) % 64;
    wr(RegSqTail, sq_tail_model);
  endtask

  function automatic behaviour_t plain(input int unsigned duration);
    return '{duration: duration, default: '0};
  endfunction

  function automatic longint unsigned take_cookie();
    next_cookie += 64'h1_0000_0003;
    return next_cookie;
  endfunction

  task automatic wait_completions(input int unsigned count, input int unsigned limit = 200000);
    int unsigned start = completions;
    int unsigned t0 = cycle;
    while (completions < start + count) begin
      free_entries();
      @(negedge clk);
      if (cycle - t0 > limit) begin
        fail($sformatf("timed out waiting for %0d completions", count));
        return;
      end
    end
  endtask

  task automatic wait_status(input logic [31:0] mask, input logic [31:0] value,
                             input int unsigned limit = 200000);
    logic [31:0] data;
    int unsigned t0 = cycle;
    do begin
      rd(RegStatus, data);
      if (cycle - t0 > limit) begin
        fail($sformatf("timed out waiting for STATUS & 0x%0h == 0x%0h", mask, value));
        return;
      end
    end while ((data & mask) != value);
  endtask

  task automatic init_rings();
    wr(RegSqBaseLo, sq_base[31:0]);
    wr(RegSqBaseHi, sq_base[63:32]);
    wr(RegCqBaseLo, cq_base[31:0]);
    wr(RegCqBaseHi, cq_base[63:32]);
  endtask

  // the block's reset returns the slots, the rings and the sequence number to zero
  function automatic void clear_ring_model();
    submitted = 0;
    sequence_number = 0;
    sq_tail_model = 0;
    cq_tail_model = 0;
    cq_head_written = 0;
  endfunction

  // reset over the given falling edges
  task automatic pulse_reset(input int unsigned cycles);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    #0.2;
    expect_eq("pready in reset", apb_rsp.pready, 0);
    rst_n = 1'b1;
  endtask

  // tests

  // A transfer set up while the block is in reset waits for pready and completes
  // after the release. Reset is released at a falling edge, after the access has
  // waited the given number of cycles.
  task automatic reset_transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                                input int unsigned held, output logic [31:0] rdata,
                                output logic err);
    @(negedge clk);
    rst_n = 1'b0;
    apb_setup(write, addr, wdata, 4'hf);
    repeat (held) @(negedge clk);
    #0.2;
    expect_eq("pready in reset", apb_rsp.pready, 0);
    rst_n = 1'b1;
    apb_complete(rdata, err);
  endtask

  task automatic reset_read(input string name, input logic [11:0] addr, input int unsigned held,
                            input logic err_expected, input logic [31:0] data_expected);
    logic [31:0] data;
    logic        err;
    reset_transfer(1'b0, addr, '0, held, data, err);
    expect_eq($sformatf("read of %s set up in reset, error (%0d)", name, held), err, err_expected);
    expect_eq($sformatf("read of %s set up in reset, data (%0d)", name, held), data, data_expected);
  endtask

  task automatic reset_write(input string name, input logic [11:0] addr, input logic [31:0] wdata,
                             input int unsigned held, input logic err_expected);
    logic [31:0] unused_data;
    logic        err;
    reset_transfer(1'b1, addr, wdata, held, unused_data, err);
    expect_eq($sformatf("write of %s set up in reset, error (%0d)", name, held), err, err_expected);
  endtask

  task automatic test_reset_access();
    logic [31:0] data;
    logic        err;
    for (int held = 0; held < 3; held++) begin
      reset_read("a hole", 12'h05c, held, 1'b1, 32'h0);
      reset_read("ID", RegId, held, 1'b0, IdValue);
      reset_read("BUILD", RegBuild, held, 1'b0, BuildValue);
      reset_write("a hole", 12'hffc, 32'hffff_ffff, held, 1'b1);
      for (logic [11:0] a = RegCtrl; a <= RegLastCookieHi; a += 4) check_reg(a, 0);
      reset_write("WDOG_LIMIT", RegWdogLimit, 32'h0001_2345 + held, held, 1'b0);
      check_reg(RegWdogLimit, 32'h0001_2345 + held);
      reset_write("IRQ_ENABLE", RegIrqEnable, 32'h5, held, 1'b0);
      check_reg(RegIrqEnable, 32'h5);
      check_reg(RegWdogLimit, 0);
    end
    reset_transfer(1'b0, RegStatus, '0, 1, data, err);
    expect_eq("read of STATUS set up in reset", data, 0);
    expect_eq("read of STATUS set up in reset, error", err, 0);
  endtask

  task automatic test_registers();
    logic [31:0] data;
    logic        err;
    check_reg(RegId, IdValue);
    check_reg(RegBuild, BuildValue);
    for (logic [11:0] a = RegCtrl; a <= RegLastCookieHi; a += 4) check_reg(a, 0);
    apb(1'b0, 12'h05c, '0, '0, data, err);
    expect_eq("unmapped read error", err, 1);
    expect_eq("unmapped read data", data, 0);
    apb(1'b1, 12'hffc, 32'hffff_ffff, 4'hf, data, err);
    expect_eq("unmapped write error", err, 1);
    apb(1'b0, RegId | 12'h3, '0, '0, data, err);
    expect_eq("low address bits ignored", data, IdValue);
    wr(RegId, 32'h0);
    check_reg(RegId, IdValue);
    wr(RegWdogLimit, 32'h1234_5678, 4'b0010);
    check_reg(RegWdogLimit, 32'h0000_5600);
    wr(RegWdogLimit, 32'h0);
    wr(RegSqBaseLo, 32'hffff_ffff);
    check_reg(RegSqBaseLo, SqLoMask);
    wr(RegSqBaseHi, 32'hffff_ffff);
    check_reg(RegSqBaseHi, 32'h0000_ffff);
    wr(RegCqBaseLo, 32'hffff_ffff);
    check_reg(RegCqBaseLo, 32'hffff_ffe0);
    wr(RegIrqEnable, 32'hffff_ffff);
    check_reg(RegIrqEnable, 32'h7);
    wr(RegIrqEnable, 32'h0);
    wr(RegSqTail, 32'h3f, 4'b1110);
    check_reg(RegSqTail, 32'h0);
    wr(RegCtrl, 32'h1, 4'b1110);
    check_reg(RegCtrl, 32'h0);
    wr(RegSqHead, 32'h25);
    check_reg(RegSqHead, 32'h25);
    wr(RegCqTail, 32'h13);
    check_reg(RegCqTail, 32'h13);
    wr(RegSqHead, 32'h0);
    wr(RegCqTail, 32'h0);
    wr(RegCtrl, 32'h1);
    check_reg(RegStatus, StEnabled, 32'h3ff);
    check_reg(RegCtrl, 32'h1);
    wr(RegSqBaseLo, 32'h0);
    check_reg(RegSqBaseLo, SqLoMask);
    wr(RegSqHead, 32'h5);
    check_reg(RegSqHead, 32'h0);
    wr(RegCtrl, 32'h0);
    wr(RegIrqStatus, 32'h7);
    check_reg(RegIrqStatus, 32'h0);
    init_rings();
    check_reg(RegSqBaseLo, sq_base[31:0]);
    check_reg(RegCqBaseHi, CqBase[63:32]);
  endtask

  task automatic test_normal(input int unsigned count);
    logic [31:0] data;
    wr(RegIrqEnable, IrqDone | IrqHalt | IrqWdog);
    wr(RegCtrl, 32'h1);
    for (int i = 0; i < count; i++) begin
      behaviour_t  b = plain($urandom_range(20, 400));
      int unsigned status = 0;
      case ($urandom_range(
          0, 5
      ))
        0: begin
          b.read_error = 1'b1;
          status = 2;
        end
        1: begin
          b.write_error = 1'b1;
          status = 3;
        end
        default: ;
      endcase
      submit(random_desc(take_cookie()), b, 1'b1, status);
    end
    wait_completions(count);
    wait_status(StBusy, 0);
    check_reg(RegCqTail, cq_tail_model);
    check_reg(RegSqHead, sq_tail_model);
    check_reg(RegLastSequence, sequence_number - 1);
    rd(RegLastStatus, data);
    expect_eq("LAST_STATUS valid", data[31], 1);
    expect_eq("LAST_STATUS index", data[23:16], (sq_tail_model + 63) % 64);
    check_reg(RegLastCookieLo, ring[(sq_tail_model+63)%64].cookie[31:0]);
    check_reg(RegLastCookieHi, ring[(sq_tail_model+63)%64].cookie[63:32]);
    check_reg(RegIrqStatus, IrqDone);
    expect_eq("irq after completions", irq, 1);
    wr(RegIrqStatus, IrqDone);
    check_reg(RegIrqStatus, 0);
    @(negedge clk);
    expect_eq("irq after clear", irq, 0);
  endtask

  task automatic test_desc_errors();
    desc_t d;
    desc_t good;
    int unsigned code;
    good = random_desc(0);
    wr(RegCtrl, 32'h1);
    for (int c = 1; c <= 12; c++) begin
      d = random_desc(take_cookie());
      case (c)
        1: d.users = $urandom_range(0, 1) ? 0 : MaxU + 1 + $urandom_range(0, 200);
        2: d.symbols = $urandom_range(0, 1) ? 0 : 14;
        3: d.nsc = $urandom_range(0, 1) ? 3312 : 12 * d.users + 4;
        4: d.stride = 10;
        5: d.mode = Fr1 ? 1 : 2;
        6: d.bits = d.bits | (64'h2 << (4 * (MaxU - 1))) | ((d.users == MaxU) ? 64'h1 : 64'h0);
        7: d.h_base = AddrLimit - 128;
        8: d.y_base = d.y_base | 64'h40;
        9: begin
          d.symbols = (d.symbols < 3) ? 3 : d.symbols;
          d.y_pitch = AddrLimit / 2;
        end
        10: d.llr[0] = AddrLimit - 1;
        11: begin
          d.users = 2 + $urandom_range(0, MaxU - 2);
          d.bits  = 0;
          for (int u = 0; u < d.users; u++) d.bits |= 64'h4 << (4 * u);
          for (int u = 1; u < d.users - 1; u++) d.llr[u] = d.llr[0] + u * 64'h10_0000;
          d.llr[d.users-1] = d.llr[0] + rules::llr_len(d, 0) - 1;
        end
        default: d.reserved34[7:0] = 8'h01;
      endcase
      code = rules::ref_check(d);
      if (code != c)
        fail($sformatf("testbench case %0d builds a descriptor with code %0d", c, code));
      submit(d, plain(50));
      if (c % 3 == 0) submit(random_desc(take_cookie()), plain($urandom_range(20, 100)));
    end
    // a region ending exactly at 2^48 is legal
    d = random_desc(take_cookie());
    d.users = 1;
    d.bits = 32'h8;
    d.llr[0] = AddrLimit - rules::llr_len(d, 0);
    expect_eq("boundary descriptor is legal", rules::ref_check(d), 0);
    submit(d, plain(30));
    // random corruptions
    for (int i = 0; i < 40; i++) begin
      d = random_desc(take_cookie());
      case ($urandom_range(
          0, 7
      ))
        0: d.users = $urandom_range(0, 255);
        1: d.nsc = $urandom_range(0, 4000);
        2: d.bits = L16 ? {$urandom, $urandom} : $urandom;
        3:
        d.llr[$urandom_range(0, MaxU-1)] = d.llr[$urandom_range(0, MaxU-1)] +
            $urandom_range(0, 5000);
        4: d.y_pitch = {$urandom_range(0, 32'h1ffff), $urandom};
        5: d.options = $urandom_range(0, 1) << 1;
        6: d.h_base = {$urandom, $urandom} & ~64'h7f;
        default: d.symbols = $urandom_range(0, 20);
      endcase
      submit(d, plain($urandom_range(10, 60)));
    end
    // regions that end within 4 KB of 2^48, on either side
    for (int i = 0; i < 48; i++) begin
      longint unsigned delta;
      int unsigned u;
      d = random_desc(take_cookie());
      delta = 128 * $urandom_range(0, 64);
      case (i % 4)
        0:
        d.h_base = (AddrLimit - rules::basepoints_of(d) * d.users * 256 + delta - 4096) & ~64'h7f;
        1: d.y_base = (AddrLimit - longint'(d.nsc) * 256 + delta - 4096) & ~64'h7f;
        2: begin
          d.symbols = 2 + $urandom_range(0, 11);
          d.y_pitch = ((AddrLimit - d.y_base - longint'(d.nsc) * 256) / (d.symbols - 1)) & ~64'h7f;
          d.y_pitch = d.y_pitch + delta - 4096;
        end
        default: begin
          u = $urandom_range(0, d.users - 1);
          d.llr[u] = AddrLimit - rules::llr_len(d, u) + $urandom_range(0, 64) - 32;
        end
      endcase
      submit(d, plain($urandom_range(10, 60)));
    end
    wait_completions(expected.size());
    wait_status(StBusy, 0);
  endtask

  // one job long enough for its counters to stop at 2^32-1
  task automatic test_saturation();
    behaviour_t b = plain(10000);
    b.flood = 1'b1;
    submit(random_desc(take_cookie()), b);
    wait_completions(1);
    wait_status(StBusy, 0);
    check_reg(RegLastSaturations, 32'hffff_ffff);
    check_reg(RegLastFloors, 32'hffff_ffff);
  endtask

  // the fourth job stalls while the third waits for ring space, which must not
  // count toward the watchdog, and is timed out once the ring has room again
  task automatic test_cq_full();
    logic [31:0] data;
    int unsigned held;
    behaviour_t b = plain(100);
    b.stall = 1'b1;
    wr(RegIrqStatus, 32'h7);
    wr(RegWdogLimit, 100);
    auto_free = 1'b0;
    wr(RegCqHead, (cq_tail_model + 3) % 64);
    for (int i = 0; i < 3; i++) submit(random_desc(take_cookie()), plain(40));
    submit(random_desc(take_cookie()), b, 1'b1, 5);
    wait_completions(2);
    held = completions;
    repeat (300) @(negedge clk);
    check_reg(RegStatus, StCqFull | StBusy | StEnabled | (32'd2 << 8), 32'h33f);
    expect_eq("no completion while full", completions, held);
    wr(RegCqHead, (cq_tail_model + 10) % 64);
    wait_completions(2);
    wait_status(StHalted, StHalted);
    check_reg(RegHaltCause, 4);
    wr(RegWdogLimit, 0);
    wr(RegIrqStatus, 32'h7);
    wr(RegCtrl, 32'h1);
    cq_head_written = cq_tail_model;
    wr(RegCqHead, cq_head_written);
    auto_free = 1'b1;
    rd(RegStatus, data);
    expect_eq("ring not full", data & StCqFull, 0);
  endtask

  task automatic test_abort();
    behaviour_t b = plain(5000);
    wr(RegIrqStatus, 32'h7);
    submit(random_desc(take_cookie()), b, 1'b1, 4);
    submit(random_desc(take_cookie()), b, 1'b1, 4);
    submit(random_desc(take_cookie()), plain(30), 1'b0);
    wait_status(32'h300, 32'h200);
    repeat (50) @(negedge clk);
    wr(RegCtrl, 32'h3);
    wait_status(StHalted, StHalted);
    check_reg(RegHaltCause, 1);
    check_reg(RegCtrl, 0);
    check_reg(RegSqHead, (sq_tail_model + 63) % 64);
    check_reg(RegIrqStatus, IrqDone);
    // the third descriptor runs after the restart
    expected.push_back('{cookie: ring[(sq_tail_model+63)%64].cookie, status: 0, detail: 0,
                       index: (sq_tail_model + 63) % 64});
    wr(RegCtrl, 32'h1);
    check_reg(RegStatus, 0, StHalted);
    wait_completions(1);
    wait_status(StBusy, 0);
    // abort while the descriptor is fetched or checked drops it
    submit(random_desc(take_cookie()), plain(30), 1'b0);
    wr(RegCtrl, 32'h2);
    wait_status(StHalted, StHalted);
    check_reg(RegSqHead, (sq_tail_model + 63) % 64);
    expected.push_back('{cookie: ring[(sq_tail_model+63)%64].cookie, status: 0, detail: 0,
                       index: (sq_tail_model + 63) % 64});
    wr(RegCtrl, 32'h1);
    wait_completions(1);
    wait_status(StBusy, 0);
    // abort while idle
    wr(RegCtrl, 32'h2);
    wait_status(StHalted | StEnabled, StHalted);
    check_reg(RegHaltCause, 1);
    wr(RegCtrl, 32'h1);
  endtask

  task automatic test_watchdog();
    behaviour_t b = plain(100);
    b.stall = 1'b1;
    wr(RegIrqStatus, 32'h7);
    wr(RegWdogLimit, 200);
    submit(random_desc(take_cookie()), b, 1'b1, 5);
    submit(random_desc(take_cookie()), b, 1'b1, 5);
    wait_status(StHalted, StHalted, 100000);
    check_reg(RegHaltCause, 4);
    check_reg(RegIrqStatus, IrqDone | IrqHalt | IrqWdog);
    check_reg(RegStatus, StHalted, 32'h3ff);
    wr(RegWdogLimit, 0);
    wr(RegIrqStatus, 32'h7);
    wr(RegCtrl, 32'h1);
  endtask

  // an abort of an idle engine, with CTRL.ENABLE clear and set, then two STATUS reads back to back
  task automatic test_idle_abort();
    logic [31:0] first;
    logic [31:0] second;
    logic [31:0] unused_data;
    logic        err;
    for (int enable = 0; enable < 2; enable++) begin
      wait_status(StBusy, 0);
      wr(RegCtrl, enable);
      wr(RegIrqStatus, 32'h7);
      check_reg(RegSqHead, sq_tail_model);
      @(negedge clk);
      apb_transfer(1'b1, RegCtrl, 32'h2, 4'hf, unused_data, err);
      expect_eq("abort write error", err, 0);
      apb_transfer(1'b0, RegStatus, '0, '0, first, err);
      expect_eq("status read error", err, 0);
      apb_transfer(1'b0, RegStatus, '0, '0, second, err);
      expect_eq("status read error", err, 0);
      expect_eq($sformatf("STATUS right after an idle abort, ENABLE %0d", enable), first & 32'h3ff,
                StHalted);
      expect_eq($sformatf("STATUS next after an idle abort, ENABLE %0d", enable), second & 32'h3ff,
                StHalted);
      check_reg(RegHaltCause, 1);
      check_reg(RegIrqStatus, 0);
      check_reg(RegCtrl, 0);
      wr(RegCtrl, 32'h1);
      check_reg(RegStatus, StEnabled, 32'h3ff);
    end
  endtask

  // Watchdog limits around the length of a completion write, so that one of them
  // expires in the cycle after the write response, when the engine is idle, and
  // shorter ones expire while the write waits.
  int unsigned idle_expiries = 0;
  int unsigned busy_expiries = 0;

  always @(posedge clk) begin
    if (rst_n && dut.wdog_expire) begin
      if (dut.busy) busy_expiries++;
      else idle_expiries++;
    end
  end

  task automatic test_idle_watchdog();
    logic [31:0] irq_status;
    int unsigned percent = ready_percent;
    int unsigned idle_before = idle_expiries;
    int unsigned busy_before = busy_expiries;
    int unsigned t0;
    ready_percent = 100;
    cpl_latency   = 10;
    for (int unsigned limit = 6; limit <= 24; limit++) begin
      wait_status(StBusy, 0);
      wr(RegIrqStatus, 32'h7);
      submit(random_desc(take_cookie()), plain(200));
      t0 = cycle;
      while (!job_start.valid && cycle - t0 < 2000) @(negedge clk);
      if (!job_start.valid) fail("job of the watchdog sweep never started");
      wr(RegWdogLimit, limit);
      wait_completions(1);
      wait_status(StBusy, 0);
      rd(RegIrqStatus, irq_status);
      if (irq_status & IrqWdog) begin
        expect_eq($sformatf("IRQ_STATUS after an expiry at limit %0d", limit), irq_status,
                  IrqDone | IrqHalt | IrqWdog);
        check_reg(RegStatus, StHalted, 32'h3ff);
        check_reg(RegHaltCause, 4);
        wr(RegWdogLimit, 0);
        wr(RegIrqStatus, 32'h7);
        wr(RegCtrl, 32'h1);
      end else begin
        expect_eq($sformatf("IRQ_STATUS without expiry at limit %0d", limit), irq_status, IrqDone);
        check_reg(RegStatus, StEnabled, 32'h3ff);
        wr(RegWdogLimit, 0);
      end
    end
    $display("watchdog sweep: %0d expiries while idle and %0d while busy",
             idle_expiries - idle_before, busy_expiries - busy_before);
    if (idle_expiries == idle_before || busy_expiries == busy_before) begin
      fail("the watchdog sweep missed an expiry while idle or while busy");
    end
    ready_percent = percent;
    cpl_latency   = 0;
    wr(RegIrqStatus, 32'h7);
  endtask

  task automatic test_fetch_error(input logic [3:0] fault_beats = 4'b0001);
    int unsigned bad;
    submit(random_desc(take_cookie()), plain(2000));
    bad = sq_tail_model;
    desc_fault[sq_base+DescSize*bad] = fault_beats;
    submit(random_desc(take_cookie()), plain(50), 1'b0);
    wait_status(StHalted, StHalted);
    check_reg(RegHaltCause, 2);
    check_reg(RegSqHead, bad);
    check_reg(RegIrqStatus, IrqDone | IrqHalt);
    desc_fault.delete(sq_base + DescSize * bad);
    expected.push_back('{cookie: ring[bad].cookie, status: 0, detail: 0, index: bad});
    wr(RegIrqStatus, 32'h7);
    wr(RegCtrl, 32'h1);
    wait_completions(1);
    wait_status(StBusy, 0);
  endtask

  task automatic test_cpl_error();
    int unsigned tail;
    logic [31:0] data;
    wr(RegIrqStatus, 32'h7);
    wait_status(StBusy, 0);
    tail = cq_tail_model;
    cpl_fault_next = 1'b1;
    // The first job must outlast the second one's fetch and check, which take up to
    // 80 cycles with 8 users and about 170 with 16.
    submit(random_desc(take_cookie()), plain(L16 ? 300 : 150));
    submit(random_desc(take_cookie()), plain(2000));
    wait_status(StHalted, StHalted);
    check_reg(RegHaltCause, 3);
    check_reg(RegCqTail, (tail + 1) % 64);
    rd(RegLastStatus, data);
    expect_eq("last index after a failed entry", data[23:16], (sq_tail_model + 63) % 64);
    check_reg(RegIrqStatus, IrqDone | IrqHalt);
    wr(RegIrqStatus, 32'h7);
    wr(RegCtrl, 32'h1);
  endtask

  task automatic test_hang_and_reset();
    behaviour_t b = plain(100);
    b.stall = 1'b1;
    b.ignore_kill = 1'b1;
    wr(RegWdogLimit, 100);
    submit(random_desc(take_cookie()), b, 1'b0);
    wait_status(StHung, StHung, 20000);
    check_reg(RegIrqStatus, IrqWdog);
    repeat (500) @(negedge clk);
    check_reg(RegStatus, StHung | StStopping | StBusy | (32'd1 << 8), 32'h3ff);
    wr(RegCtrl, 32'h1);
    check_reg(RegCtrl, 0);
    // reset returns every register to its reset value
    @(negedge clk);
    pulse_reset(2);
    for (logic [11:0] a = RegCtrl; a <= RegLastCookieHi; a += 4) check_reg(a, 0);
    expect_eq("irq after reset", irq, 0);
  endtask

  // interference vectors: U + K up to the build's user count, and the H region over U + K
  // vectors per basepoint
  task automatic test_interference();
    desc_t d;
    longint unsigned h_size;
    wr(RegCtrl, 32'h1);
    for (int u = 1; u <= MaxU; u++) begin
      d = spread(random_desc(take_cookie()), u);
      d.interference = MaxU - u;
      submit(d, plain($urandom_range(20, 80)));
      d = spread(random_desc(take_cookie()), u);
      d.interference = MaxU - u + 1;
      submit_code(d, 1);
      if (u < MaxU) begin
        d = spread(random_desc(take_cookie()), u);
        d.interference = 1;
        submit(d, plain($urandom_range(20, 80)));
      end
    end
    d = random_desc(take_cookie());
    d.users = 0;
    d.bits = 0;
    d.interference = 1;
    submit_code(d, 1);
    d = spread(random_desc(take_cookie()), 1);
    d.interference = 255;
    submit_code(d, 1);
    // the users code ranks before every other, reserved byte 0x07 is still checked
    d = spread(random_desc(take_cookie()), MaxU);
    d.interference = 1;
    d.symbols = 0;
    d.options = 8'h40;
    submit_code(d, 1);
    d = spread(random_desc(take_cookie()), 1 + $urandom_range(0, MaxU - 2));
    d.options = 8'h02;
    submit_code(d, 12);
    // H regions that end at 2^48 or 128 bytes beyond, also where U vectors would still fit
    for (int i = 0; i < 8; i++) begin
      d = spread(random_desc(take_cookie()), 1 + $urandom_range(0, MaxU - 2));
      d.interference = 1 + $urandom_range(0, MaxU - d.users - 1);
      h_size = rules::basepoints_of(d) * rules::columns_of(d) * 256;
      d.h_base = AddrLimit - h_size + ((i % 2 == 0) ? 0 : 128);
      submit(d, plain($urandom_range(20, 80)));
    end
    // random counts, in and out of range
    for (int i = 0; i < 24; i++) begin
      d = spread(random_desc(take_cookie()), 1 + $urandom_range(0, MaxU - 1));
      if (i % 3 == 0) d.interference = $urandom_range(0, 255);
      else d.interference = $urandom_range(0, MaxU - d.users);
      submit(d, plain($urandom_range(20, 120)));
    end
    wait_completions(expected.size());
    wait_status(StBusy, 0);
    for (int c = 2; c <= MaxU; c++) begin
      if (!started_interference.exists(c))
        fail($sformatf("no job with interference vectors and %0d columns started", c));
    end
  endtask

  // 16-layer build
  function automatic desc_t spread(input desc_t d, input int unsigned users);
    int unsigned qs[4] = '{2, 4, 6, 8};
    longint unsigned next = {$urandom_range(0, 32'h3fff), $urandom};
    d.users = users;
    d.bits  = 0;
    for (int u = 0; u < users && u < MaxU; u++) begin
      d.bits |= longint'(qs[$urandom_range(0, 3)]) << (4 * u);
    end
    for (int u = 0; u < users && u < MaxU; u++) begin
      d.llr[u] = next + $urandom_range(0, 100);
      next = d.llr[u] + rules::llr_len(d, u);
    end
    return d;
  endfunction

  task automatic submit_code(input desc_t d, input int unsigned code);
    expect_eq("reference check code", rules::ref_check(d), code);
    submit(d, plain($urandom_range(20, 80)));
  endtask

  task automatic test_l16_sq_base();
    wait_status(StBusy, 0);
    wr(RegCtrl, 32'h0);
    wr(RegSqBaseLo, 32'h0000_0080);
    check_reg(RegSqBaseLo, 32'h0);
    wr(RegSqBaseLo, 32'h89ab_cdff);
    check_reg(RegSqBaseLo, 32'h89ab_cd00);
    init_rings();
    check_reg(RegSqBaseLo, sq_base[31:0]);
    wr(RegCtrl, 32'h1);
  endtask

  task automatic test_l16_users();
    desc_t d;
    wr(RegCtrl, 32'h1);
    // every user active, so every field of the context is checked at the start
    for (int i = 0; i < 6; i++) begin
      submit_code(spread(random_desc(take_cookie()), 16), 0);
    end
    for (int n = 9; n < 16; n++) begin
      submit_code(spread(random_desc(take_cookie()), n), 0);
    end
    d = spread(random_desc(take_cookie()), 16);
    d.users = 0;
    submit_code(d, 1);
    d = spread(random_desc(take_cookie()), 16);
    d.users = 17;
    submit_code(d, 1);
    // Q of users 8 to 15
    d = spread(random_desc(take_cookie()), 16);
    d.bits = d.bits & ~(64'hf << 60);
    submit_code(d, 6);
    d = spread(random_desc(take_cookie()), 9);
    d.bits = d.bits | (64'h2 << 36);
    submit_code(d, 6);
    d = spread(random_desc(take_cookie()), 8);
    d.bits = d.bits | (64'h4 << 32);
    submit_code(d, 6);
    d = spread(random_desc(take_cookie()), 12);
    d.bits = (d.bits & ~(64'hf << 40)) | (64'h3 << 40);
    submit_code(d, 6);
    wait_completions(expected.size());
    wait_status(StBusy, 0);
    if (!started_users.exists(16)) fail("no job with 16 users started");
  endtask

  // users 3 and 14 overlap, apart from the other users' regions
  task automatic test_l16_overlap();
    desc_t d;
    for (int i = 0; i < 4; i++) begin
      d = spread(random_desc(take_cookie()), 16);
      d.llr[3] = 64'h0000_6000_0000_0000 + {$urandom_range(0, 32'hfff), $urandom};
      if (i % 2 == 0) d.llr[14] = d.llr[3] + rules::llr_len(d, 3) - 1;
      else d.llr[14] = d.llr[3] - rules::llr_len(d, 14) + 1;
      submit_code(d, 11);
      // the same pair touching is legal
      if (i % 2 == 0) d.llr[14] = d.llr[3] + rules::llr_len(d, 3);
      else d.llr[14] = d.llr[3] - rules::llr_len(d, 14);
      d.cookie = take_cookie();
      submit_code(d, 0);
    end
    // the smallest failing code is reported
    d = spread(random_desc(take_cookie()), 16);
    d.llr[3] = 64'h0000_6000_0000_0000;
    d.llr[14] = d.llr[3] + 1;
    d.reserved_c0[511-:8] = 8'h80;
    submit_code(d, 11);
    d = spread(random_desc(take_cookie()), 16);
    d.llr[3] = 64'h0000_6000_0000_0000;
    d.llr[14] = d.llr[3] + 1;
    d.llr[15] = AddrLimit - 2;
    submit_code(d, 10);
    // an inactive user's base may overlap anything
    d = spread(random_desc(take_cookie()), 14);
    d.llr[14] = d.llr[3];
    submit_code(d, 0);
    wait_completions(expected.size());
    wait_status(StBusy, 0);
  endtask

  task automatic test_l16_reserved();
    desc_t d;
    int unsigned position;
    for (int i = 0; i < 8; i++) begin
      d = spread(random_desc(take_cookie()), 1 + $urandom_range(0, 15));
      position = (i == 0) ? 0 : (i == 1) ? 63 : $urandom_range(0, 63);
      d.reserved_c0[8*position+:8] = 8'($urandom_range(1, 255));
      submit_code(d, 12);
    end
    d = spread(random_desc(take_cookie()), 16);
    // byte 0x39 holds the set starts at 8 to 12, so bit 13 stands in for its bit 0
    position = $urandom_range(0, 7) % 2;
    d.reserved34[8*position+:8] = (position == 1) ? 8'h20 : 8'h01;
    submit_code(d, 12);
    wait_completions(expected.size());
    wait_status(StBusy, 0);
  endtask

  // SQ_BASE on a 4 KB boundary, so that entries 15, 31, 47 and 63 fill the last
  // 256 bytes of their pages, the last one ending where the address carries into bit 47
  task automatic test_l16_ring_page();
    int unsigned entries[4] = '{15, 31, 47, 63};
    wait_status(StBusy, 0);
    wr(RegCtrl, 32'h0);
    sq_base = 64'h0000_7fff_ffff_c000;
    init_rings();
    foreach (entries[i]) begin
      wr(RegSqHead, entries[i]);
      wr(RegSqTail, entries[i]);
      sq_tail_model = entries[i];
      wr(RegCtrl, 32'h1);
      submit_code(spread(random_desc(take_cookie()), 16), 0);
      wait_completions(1);
      wait_status(StBusy, 0);
      expect_eq($sformatf("address of entry %0d", entries[i]), last_fetch_addr,
                sq_base + 256 * entries[i]);
      wr(RegCtrl, 32'h0);
    end
    sq_base = SqBase;
    init_rings();
    wr(RegCtrl, 32'h1);
  endtask

  // channel-set starts
  function automatic desc_t with_sets(input desc_t d, input int unsigned symbols,
                                      input logic [15:0] starts);
    d.symbols = symbols;
    d.set_starts = starts;
    return spread(d, d.users);
  endfunction

  // starts drawn below S, so that the job has the given number of sets
  function automatic logic [15:0] draw_starts(input int unsigned symbols, input int unsigned sets);
    logic [15:0] starts = '0;
    int unsigned placed = 1;
    int unsigned s;
    while (placed < sets) begin
      s = $urandom_range(1, symbols - 1);
      if (!starts[s]) begin
        starts[s] = 1'b1;
        placed++;
      end
    end
    return starts;
  endfunction

  task automatic test_channel_sets();
    desc_t d;
    int unsigned symbols;
    int unsigned sets;
    longint unsigned one_set;
    int unsigned wanted[4] = '{1, 2, 5, 13};
    wr(RegCtrl, 32'h1);

    // a start at S with an h_base whose region holds one set but not two
    d = with_sets(random_desc(take_cookie()), 4, 16'h0010);
    one_set = rules::set_pitch_of(d);
    d.h_base = AddrLimit - one_set;
    submit_code(d, 13);
    d.cookie = take_cookie();
    d.set_starts = 16'h0008;
    submit_code(d, 7);
    d.cookie = take_cookie();
    d.h_base = AddrLimit - 2 * one_set;
    submit_code(d, 0);

    // reserved bits of the field, also beside a start at S
    for (int b = 13; b <= 15; b++) begin
      d = with_sets(random_desc(take_cookie()), 13, 16'h1 << b);
      submit_code(d, 12);
      d = with_sets(random_desc(take_cookie()), 4, (16'h1 << b) | 16'h0006);
      submit_code(d, 12);
    end
    d = with_sets(random_desc(take_cookie()), 13, 16'h0001);
    submit_code(d, 12);
    d = with_sets(random_desc(take_cookie()), 3, 16'h0009);
    submit_code(d, 12);

    // a set at every symbol, at both strides, and at the H region limit
    for (int i = 0; i < 4; i++) begin
      d = with_sets(random_desc(take_cookie()), 13, 16'h1ffe);
      d.stride = (i % 2 == 0) ? 5 : 15;
      if (i >= 2) d.h_base = AddrLimit - 13 * rules::set_pitch_of(d) + ((i == 3) ? 128 : 0);
      submit_code(d, (i == 3) ? 7 : 0);
    end

    // S = 1 takes no start
    d = with_sets(random_desc(take_cookie()), 1, 16'h0000);
    submit_code(d, 0);
    for (int i = 0; i < 3; i++) begin
      d = with_sets(random_desc(take_cookie()), 1, 16'h2 << $urandom_range(0, 11));
      submit_code(d, 13);
    end

    // a last set of one symbol
    d = with_sets(random_desc(take_cookie()), 7, 16'h0040);
    submit_code(d, 0);
    d = with_sets(random_desc(take_cookie()), 13, 16'h1008);
    submit_code(d, 0);
    d = with_sets(random_desc(take_cookie()), 5, 16'h001e);
    submit_code(d, 0);

    // the H region covers D sets: D fit exactly, D fit but for 128 bytes, D - 1 fit
    for (int i = 0; i < 18; i++) begin
      symbols = $urandom_range(2, 13);
      sets = $urandom_range(2, symbols);
      d = spread(random_desc(take_cookie()), 1 + $urandom_range(0, MaxU - 1));
      d.interference = $urandom_range(0, MaxU - d.users);
      d = with_sets(d, symbols, draw_starts(symbols, sets));
      case (i % 3)
        0: d.h_base = AddrLimit - sets * rules::set_pitch_of(d);
        1: d.h_base = AddrLimit - sets * rules::set_pitch_of(d) + 128;
        default: d.h_base = AddrLimit - (sets - 1) * rules::set_pitch_of(d);
      endcase
      submit_code(d, (i % 3 == 0) ? 0 : 7);
    end

    // random fields, starts at or above S and reserved bits among them
    for (int i = 0; i < 40; i++) begin
      symbols = $urandom_range(1, 13);
      d = with_sets(random_desc(take_cookie()), symbols, 16'($urandom));
      if (i % 2 == 0) d.set_starts &= 16'h1ffe;
      if (i % 4 == 0) d.set_starts &= 16'((1 << symbols) - 2);
      if (i % 5 == 0) begin
        d.h_base = AddrLimit - rules::sets_of(d) * rules::set_pitch_of(d) +
            128 * $urandom_range(0, 1);
      end
      submit(d, plain($urandom_range(20, 80)));
    end

    wait_completions(expected.size());
    wait_status(StBusy, 0);
    foreach (wanted[i]) begin
      if (!started_sets.exists(wanted[i])) begin
        fail($sformatf("no job with %0d sets started", wanted[i]));
      end
    end
  endtask

  // The probe's base changes at random cycles, often where the index carries into
  // the high part. Its address must be right whenever it says settled, and it must
  // say so once the high part has held for two edges.
  task automatic test_ring_probe();
    localparam int unsigned Align = $clog2(DescSize);
    localparam int unsigned Split = Align + RingIdxWidth;
    addr_t base = probe_base;
    addr_t next;
    int unsigned held = 0;
    int unsigned settled_cycles = 0;
    int unsigned carried = 0;
    int unsigned pick;
    int unsigned flip;
    int unsigned offset;
    for (int i = 0; i < 4000; i++) begin
      @(negedge clk);
      held++;
      if (probe_settled) begin
        settled_cycles++;
        expect_eq("probe address", probe_addr, addr_t'(base + (addr_t'(probe_index) << Align)));
        if ((base >> Split) != ((base + (addr_t'(probe_index) << Align)) >> Split)) carried++;
      end
      if (held >= 2 && !probe_settled) begin
        fail($sformatf("ring address not settled %0d edges after its base", held));
      end
      next   = base;
      pick   = $urandom_range(0, 7);
      flip   = $urandom_range(Split, AddrWidth - 1);
      offset = $urandom_range(0, 63);
      case (pick)
        0: next = addr_t'({$urandom, $urandom});
        1: next = addr_t'({$urandom, $urandom} | 64'h3fff_ffff) - (addr_t'(offset) << Align);
        2: next[Split-1:Align] = RingIdxWidth'($urandom);
        3: next[flip] = !next[flip];
        default: ;
      endcase
      next[Align-1:0] = '0;
      if ((next >> Split) != (base >> Split)) held = 0;
      base = next;
      probe_base = base;
      probe_index = RingIdxWidth'($urandom);
      #0.2;
      if (probe_settled) begin
        expect_eq("probe address as its base changes", probe_addr,
                  addr_t'(base + (addr_t'(probe_index) << Align)));
      end
    end
    if (settled_cycles < 1000 || carried < 200) begin
      fail($sformatf("probe settled in %0d cycles, %0d with a carry", settled_cycles, carried));
    end
  endtask

  // A base write followed by the enable write, back to back on the APB or with
  // idle cycles between them. The entries sit where the index carries into the
  // high part of the base, and the bases written before them differ there.
  task automatic write_burst(input logic [11:0] addr[5], input logic [31:0] data[5],
                             input int unsigned gap);
    logic [31:0] unused_data;
    logic        err;
    @(negedge clk);
    foreach (addr[i]) begin
      apb_transfer(1'b1, addr[i], data[i], 4'hf, unused_data, err);
      if (err) fail($sformatf("write of 0x%03h answered with an error", addr[i]));
      repeat (gap) @(negedge clk);
    end
  endtask

  task automatic test_ring_base_timing();
    logic [11:0] addr[5];
    logic [31:0] data[5];
    int unsigned head;
    int unsigned tail;
    for (int gap = 0; gap < 2; gap++) begin
      for (int order = 0; order < 3; order++) begin
        wait_status(StBusy, 0);
        wr(RegCtrl, 32'h0);
        sq_base = SqBase;
        cq_base = CqBase;
        init_rings();
        head = $urandom_range(1, 63);
        tail = $urandom_range(1, 63);
        wr(RegSqHead, head);
        wr(RegSqTail, head);
        sq_tail_model = head;
        wr(RegCqTail, tail);
        wr(RegCqHead, tail);
        cq_tail_model   = tail;
        cq_head_written = tail;
        submit_code(spread(random_desc(take_cookie()), 1 + $urandom_range(0, MaxU - 1)), 0);
        sq_base = 64'h0000_7abd_0000_0000 - DescSize * head;
        cq_base = 64'h0000_0def_0000_0000 - 32 * tail;
        case (order)
          0: begin
            addr = '{RegCqBaseLo, RegCqBaseHi, RegSqBaseLo, RegSqBaseHi, RegCtrl};
            data = '{cq_base[31:0], cq_base[63:32], sq_base[31:0], sq_base[63:32], 32'h1};
          end
          1: begin
            addr = '{RegCqBaseHi, RegSqBaseHi, RegCqBaseLo, RegSqBaseLo, RegCtrl};
            data = '{cq_base[63:32], sq_base[63:32], cq_base[31:0], sq_base[31:0], 32'h1};
          end
          default: begin
            addr = '{RegSqBaseLo, RegSqBaseHi, RegCqBaseLo, RegCqBaseHi, RegCtrl};
            data = '{sq_base[31:0], sq_base[63:32], cq_base[31:0], cq_base[63:32], 32'h1};
          end
        endcase
        write_burst(addr, data, gap);
        wait_completions(1);
        wait_status(StBusy, 0);
        expect_eq($sformatf("fetch address after base writes %0d apart", gap + 1), last_fetch_addr,
                  64'h0000_7abd_0000_0000);
        check_reg(RegCqTail, (tail + 1) % 64);
      end
    end
    wr(RegCtrl, 32'h0);
    sq_base = SqBase;
    cq_base = CqBase;
    init_rings();
    wr(RegCtrl, 32'h1);
  endtask

  // soft input, each job with a prior region of its own
  longint unsigned next_prior = 64'h0000_3000_0000_0000;

  function automatic desc_t soft_desc(input int unsigned users);
    desc_t d = spread(random_desc(take_cookie()), users);
    d.options = 1;
    d.prior_base = next_prior;
    next_prior += 64'h100_0000;
    return d;
  endfunction

  function automatic int unsigned some_users();
    return 1 + $urandom_range(0, MaxU - 1);
  endfunction

  task automatic expect_header_reads(input desc_t d, input int unsigned reads);
    expect_eq($sformatf("header reads of the job with cookie 0x%0h", d.cookie), header_reads.exists(
              d.prior_base) ? header_reads[d.prior_base] : 0, reads);
  endtask

  // check 0x0E and the order of the codes around it
  task automatic test_soft_prior_base();
    desc_t d;
    desc_t reads[$];
    desc_t none [$];
    wr(RegCtrl, 32'h1);
    for (int a = 0; a < 7; a++) begin
      d = soft_desc(some_users());
      d.prior_base += 64'h1 << a;
      submit_code(d, 14);
      none.push_back(d);
    end
    // region ends at 2^48, 128 bytes below it and 128 bytes beyond it
    for (int i = 0; i < 9; i++) begin
      d = soft_desc(some_users());
      d.prior_base = AddrLimit - rules::prior_bytes(d) + 128 * ((i % 3) - 1);
      submit_code(d, (i % 3 == 2) ? 14 : 0);
      if (i % 3 == 2) none.push_back(d);
      else reads.push_back(d);
    end
    // the largest region
    d = soft_desc(MaxU);
    d.symbols = 13;
    d.nsc = 3300;
    d = spread(d, MaxU);
    d.prior_base = AddrLimit - rules::prior_bytes(d);
    submit_code(d, 0);
    reads.push_back(d);
    d.cookie = take_cookie();
    d.prior_base += 128;
    submit_code(d, 14);
    none.push_back(d);
    d.cookie = take_cookie();
    d.prior_base = AddrLimit - 128;
    submit_code(d, 14);
    none.push_back(d);
    // without the option prior_base must be 0
    for (int i = 0; i < 4; i++) begin
      d = spread(random_desc(take_cookie()), some_users());
      d.prior_base = (i == 0) ? 64'h1 : (i == 1) ? 64'h80 : (i == 2) ? 64'h8000_0000_0000 :
          {$urandom_range(1, 32'hffff), $urandom};
      submit_code(d, 14);
      none.push_back(d);
    end
    // smaller codes first
    d = soft_desc(some_users());
    d.prior_base += 64'h40;
    d.options = 8'h81;
    submit_code(d, 12);
    none.push_back(d);
    d = with_sets(soft_desc(some_users()), 4, 16'h0010);
    d.prior_base = AddrLimit - 128;
    submit_code(d, 13);
    none.push_back(d);
    d = soft_desc(some_users());
    d.prior_base += 64'h20;
    d.y_base = d.y_base | 64'h40;
    submit_code(d, 8);
    none.push_back(d);
    // descriptor errors with the option set read no header
    d = soft_desc(some_users());
    d.users = 0;
    submit_code(d, 1);
    none.push_back(d);
    d = soft_desc(some_users());
    d.symbols = 14;
    submit_code(d, 2);
    none.push_back(d);
    d = soft_desc(some_users());
    d.stride = 10;
    submit_code(d, 4);
    none.push_back(d);
    d = soft_desc(some_users());
    d.h_base = AddrLimit - 128;
    submit_code(d, 7);
    none.push_back(d);
    d = soft_desc(some_users());
    d.options = 8'h03;
    submit_code(d, 12);
    none.push_back(d);
    wait_completions(expected.size());
    wait_status(StBusy, 0);
    foreach (reads[i]) expect_header_reads(reads[i], 1);
    foreach (none[i]) expect_header_reads(none[i], 0);
  endtask

  // check 0x0F, each kind of failing header and legal headers at the limits
  task automatic test_soft_header();
    desc_t d;
    header_t h;
    int unsigned u;
    int unsigned kind;
    wr(RegCtrl, 32'h1);
    for (int i = 0; i < 28; i++) begin
      kind = i % 7;
      d = soft_desc((kind == 2) ? 1 + $urandom_range(0, MaxU - 2) : some_users());
      h = make_header(d);
      u = $urandom_range(0, d.users - 1);
      case (kind)
        0: h[16*u+:16] = 16'd255;
        1: h[16*u+:16] = 16'($urandom_range(0, 255));
        2: h[16*$urandom_range(d.users, MaxU-1)+:16] = 16'($urandom_range(1, 65535));
        3: h[8*(2*MaxU)+:8] = 8'($urandom_range(1, 255));
        4: h[8*127+:8] = 8'h80;
        5: h[8*$urandom_range(2*MaxU, 127)+:8] = 8'($urandom_range(1, 255));
        default: begin
          for (int v = 0; v < d.users; v++) h[16*v+:16] = (v % 2 == 0) ? 16'd256 : 16'hffff;
        end
      endcase
      header_mem[d.prior_base] = h;
      expect_eq($sformatf("reference header code of kind %0d", kind), rules::ref_header(d, h),
                (kind == 6) ? 0 : 15);
      submit(d, plain($urandom_range(20, 120)));
    end
    wait_completions(expected.size());
    wait_status(StBusy, 0);
  endtask

  // a read error on the header fails its job alone, and the engine goes on
  task automatic test_soft_header_error();
    desc_t d;
    desc_t bad[$];
    logic [31:0] data;
    wr(RegIrqStatus, 32'h7);
    wr(RegCtrl, 32'h1);
    for (int i = 0; i < 6; i++) begin
      if (i % 2 == 0) submit(random_desc(take_cookie()), plain($urandom_range(100, 400)));
      d = soft_desc(some_users());
      header_fault[d.prior_base] = 1'b1;
      submit(d, plain(50), 1'b1, 2);
      bad.push_back(d);
      submit(soft_desc(some_users()), plain($urandom_range(20, 200)));
    end
    wait_completions(expected.size());
    wait_status(StBusy, 0);
    foreach (bad[i]) expect_header_reads(bad[i], 1);
    rd(RegStatus, data);
    expect_eq("enabled after header read errors", data & (StEnabled | StHalted | StStopping),
              StEnabled);
    check_reg(RegIrqStatus, IrqDone);
    wr(RegIrqStatus, 32'h7);
  endtask

  // loadings against N0 r[c] rounded, N0 up to its largest and r up to 255.996
  task automatic test_soft_loadings();
    desc_t d;
    header_t h;
    int unsigned noise[6] = '{32'hffff_ffff, 32'h1, 32'h3, 32'hff, 32'h8000_0001, 32'h0};
    logic [15:0] r[8] = '{
        16'hffff,
        16'h0100,
        16'h0101,
        16'h017f,
        16'h0180,
        16'h0181,
        16'h8080,
        16'hfffe
    };
    wr(RegCtrl, 32'h1);
    for (int i = 0; i < 12; i++) begin
      d = soft_desc((i % 3 == 0) ? MaxU : some_users());
      d.noise = (i < 6) ? noise[i] : $urandom;
      if (d.users < MaxU && i % 2 == 1) d.interference = $urandom_range(1, MaxU - d.users);
      h = '0;
      for (int u = 0; u < d.users; u++) h[16*u+:16] = r[(u+i)%8];
      header_mem[d.prior_base] = h;
      submit_code(d, 0);
    end
    // the model's own arithmetic at the largest product
    expect_eq("model loading at N0 max and r 255.996",
              (longint'(32'hffff_ffff) * 16'hffff + 128) >> 8, 40'hff_feff_ff00);
    wait_completions(expected.size());
    wait_status(StBusy, 0);
  endtask

  // soft-input and plain jobs back to back, both slots in use
  task automatic test_soft_mixed();
    desc_t d;
    behaviour_t b;
    int unsigned status;
    wr(RegCtrl, 32'h1);
    for (int i = 0; i < 24; i++) begin
      b = plain($urandom_range(20, 300));
      status = 0;
      if ($urandom_range(0, 5) == 0) begin
        b.read_error = 1'b1;
        status = 2;
      end
      if ($urandom_range(0, 1) == 0) d = soft_desc(some_users());
      else d = spread(random_desc(take_cookie()), some_users());
      submit(d, b, 1'b1, status);
    end
    wait_completions(expected.size());
    wait_status(StBusy, 0);
  endtask

  // abort and watchdog while a header read is outstanding: the job is in flight
  task automatic test_soft_stops();
    desc_t d;
    wr(RegIrqStatus, 32'h7);
    wr(RegCtrl, 32'h1);
    d = soft_desc(some_users());
    header_delay[d.prior_base] = 600;
    submit(d, plain(30), 1'b1, 4);
    while (!header_reads.exists(d.prior_base)) @(negedge clk);
    repeat (100) @(negedge clk);
    wr(RegCtrl, 32'h2);
    wait_status(StHalted, StHalted);
    check_reg(RegHaltCause, 1);
    check_reg(RegSqHead, sq_tail_model);
    check_reg(RegCqTail, cq_tail_model);
    wr(RegIrqStatus, 32'h7);
    // the other slot running a plain job meanwhile
    wr(RegCtrl, 32'h1);
    submit(random_desc(take_cookie()), plain(3000), 1'b1, 4);
    d = soft_desc(some_users());
    header_delay[d.prior_base] = 300;
    submit(d, plain(30), 1'b1, 4);
    while (!header_reads.exists(d.prior_base)) @(negedge clk);
    wr(RegCtrl, 32'h2);
    wait_status(StHalted, StHalted);
    check_reg(RegHaltCause, 1);
    wr(RegIrqStatus, 32'h7);
    // a header within the watchdog limit, then one beyond it
    wr(RegWdogLimit, 200);
    wr(RegCtrl, 32'h1);
    d = soft_desc(some_users());
    header_delay[d.prior_base] = 100;
    submit(d, plain(30));
    wait_completions(1);
    wait_status(StBusy, 0);
    d = soft_desc(some_users());
    header_delay[d.prior_base] = 700;
    submit(d, plain(30), 1'b1, 5);
    wait_status(StHung, StHung, 20000);
    wait_status(StHalted, StHalted);
    check_reg(RegHaltCause, 4);
    check_reg(RegIrqStatus, IrqDone | IrqHalt | IrqWdog);
    check_reg(RegSqHead, sq_tail_model);
    wr(RegWdogLimit, 0);
    wr(RegIrqStatus, 32'h7);
    wr(RegCtrl, 32'h1);
    submit(soft_desc(some_users()), plain(40));
    wait_completions(1);
    wait_status(StBusy, 0);
  endtask

  // reset while a header read is outstanding, then a soft-input and a plain job
  task automatic test_soft_reset();
    desc_t d;
    wr(RegCtrl, 32'h1);
    d = soft_desc(some_users());
    header_delay[d.prior_base] = 400;
    submit(d, plain(30), 1'b0);
    while (!header_reads.exists(d.prior_base)) @(negedge clk);
    repeat (20) @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    cpl_writes.delete();
    clear_ring_model();
    for (logic [11:0] a = RegCtrl; a <= RegLastCookieHi; a += 4) check_reg(a, 0);
    init_rings();
    wr(RegCtrl, 32'h1);
    submit(soft_desc(some_users()), plain(60));
    submit(spread(random_desc(take_cookie()), some_users()), plain(60));
    wait_completions(2);
    wait_status(StBusy, 0);
    expect_eq("header reads of the job cut by the reset", header_reads[d.prior_base], 1);
  endtask

  // a build without soft input takes the option bit as reserved
  task automatic test_soft_rejected();
    desc_t d;
    wr(RegCtrl, 32'h1);
    for (int i = 0; i < 6; i++) begin
      d = spread(random_desc(take_cookie()), some_users());
      d.options = 8'h01;
      if (i % 2 == 1) d.prior_base = next_prior;
      submit_code(d, 12);
      d = spread(random_desc(take_cookie()), some_users());
      d.prior_base = next_prior;
      submit_code(d, 14);
      next_prior += 64'h100_0000;
    end
    wait_completions(expected.size());
    wait_status(StBusy, 0);
    expect_eq("header reads in a build without soft input", header_reads.size(), 0);
  endtask

  // check time of every descriptor, from its last beat to its outcome
  localparam int unsigned CheckCycles = L16 ? 131 : 39;

  int unsigned                    check_edges;
  int unsigned                    check_last_beat;
  bit                             check_pending;
  bit                             check_head_write;
  logic        [RingIdxWidth-1:0] check_head;
  int unsigned                    checks_passed;
  int unsigned                    checks_failed;

  // start of each soft-input job, from its header beat (12 cycles in the 8-user
  // builds and 20 in the 16-layer build)
  localparam int unsigned StartAfterHeader = MaxU + 4;
  int unsigned header_edge;
  bit          header_pending;
  int unsigned soft_starts;
  int unsigned soft_start_min = '1;
  int unsigned soft_start_max;

  function automatic bit started_soft();
    longint unsigned cookie = job_ctx[job_start.slot].cookie;
    return by_cookie.exists(cookie) && rules::soft_of(by_cookie[cookie]);
  endfunction

  // halt cause rule
  //
  // The read DMA registers an R beat once on its way to desc_rsp and the write DMA registers a
  // B response twice on its way to cpl_rsp. At these ports a descriptor read error therefore
  // arises in the cycle of its beat and a completion write error in the cycle of its response.
  typedef struct {
    int unsigned begin_cycle;
    int unsigned end_cycle;
    logic [7:0]  cause;
  } halt_record_t;

  halt_record_t       halt_log         [$];
  bit                 rule_in_halt;
  logic         [7:0] rule_cause;
  bit                 rule_desc_failed;
  int unsigned        abort_cycle;
  int unsigned        desc_error_cycle;
  int unsigned        cpl_error_cycle;
  int unsigned        wdog_cycle;

  // the halt that began in the given cycle
  function automatic halt_record_t halt_from(input int unsigned begin_cycle);
    for (int i = halt_log.size() - 1; i >= 0; i--) begin
      if (halt_log[i].begin_cycle == begin_cycle) return halt_log[i];
    end
    errors++;
    $error("no halt began in cycle %0d", begin_cycle);
    return '{default: 0};
  endfunction

  // just after the falling edge that starts the given cycle
  task automatic to_cycle(input int unsigned target);
    do begin
      @(negedge clk);
      #0.1;
    end while (cycle < target);
  endtask

  // just after the falling edge of the first cycle with a descriptor fetch requested
  task automatic wait_fetch();
    do begin
      @(negedge clk);
      #0.1;
    end while (fetches.size() == 0);
  endtask

  // a CTRL abort whose access phase is in the given cycle
  task automatic abort_at(input int unsigned target);
    logic [31:0] unused_data;
    logic        err;
    if (cycle + 1 >= target) begin
      fail($sformatf("abort for cycle %0d set up too late, in cycle %0d", target, cycle));
      return;
    end
    to_cycle(target - 1);
    apb_setup(1'b1, RegCtrl, 32'h2, 4'hf);
    #0.2;
    apb_complete(unused_data, err);
    if (err) fail("abort answered with an error");
  endtask

  int unsigned abort_first_hits;
  int unsigned tie_hits;
  int unsigned kept_hits;
  int unsigned end_hits;

  // HALT_CAUSE and IRQ_STATUS.HALT after an abort k cycles after an error that arose in
  // error_at with the given cause
  task automatic check_race(input string what, input int k, input int unsigned error_at,
                            input logic [7:0] error_cause);
    logic [31:0] cause;
    logic [31:0] irq_status;
    halt_record_t first;
    wait_status(StHalted, StHalted);
    rd(RegHaltCause, cause);
    rd(RegIrqStatus, irq_status);
    if (int'(abort_cycle - error_at) != k) begin
      fail($sformatf(
           "%s, abort at %0d: abort in cycle %0d, error in %0d", what, k, abort_cycle, error_at));
    end
    if (k < 0) begin
      expect_eq($sformatf("%s, abort at %0d: HALT_CAUSE", what, k), cause, 1);
      expect_eq($sformatf("%s, abort at %0d: IRQ_STATUS.HALT", what, k), irq_status & IrqHalt, 0);
      $display("%s, abort at %0d: HALT_CAUSE %0d, IRQ_STATUS 0x%0h", what, k, cause, irq_status);
      if (k == -1) abort_first_hits++;
      return;
    end
    first = halt_from(error_at);
    expect_eq($sformatf("%s, abort at %0d: cause of the error's halt", what, k), first.cause,
              error_cause);
    expect_eq($sformatf("%s, abort at %0d: IRQ_STATUS.HALT", what, k), irq_status & IrqHalt,
              IrqHalt);
    if (error_at + k < first.end_cycle) begin
      expect_eq($sformatf("%s, abort at %0d: HALT_CAUSE", what, k), cause, error_cause);
      if (k == 0) tie_hits++;
      else kept_hits++;
    end else begin
      expect_eq($sformatf("%s, abort at %0d: HALT_CAUSE", what, k), cause, 1);
      if (error_at + k == first.end_cycle) end_hits++;
    end
    $display("%s, abort at %0d: HALT_CAUSE %0d, IRQ_STATUS 0x%0h, halt %0d to %0d", what, k, cause,
             irq_status, first.begin_cycle, first.end_cycle);
  endtask

  // An abort swept across a descriptor read error. A long job in the other slot keeps the halt
  // going, and without it the halt ends once the fetch is over.
  task automatic sweep_desc_abort(input logic [3:0] fault_beats, input bit with_job);
    string what = $sformatf("descriptor error on beats %b", fault_beats[Beats-1:0]);
    if (with_job) what = {what, " beside a job"};
    for (int k = -2; k <= 3; k++) begin
      int unsigned bad;
      int unsigned error_at;
      wait_status(StBusy, 0);
      wr(RegIrqStatus, 32'h7);
      if (with_job) begin
        submit(random_desc(take_cookie()), plain(3000), 1'b1, 4);
        wait_status(32'h300, 32'h100);
      end

      desc_hold = 1'b1;
      bad = sq_tail_model;
      desc_fault[sq_base+DescSize*bad] = fault_beats;
      submit(random_desc(take_cookie()), plain(30), 1'b0);
      wait_fetch();
      fetches[0].due = cycle + 8;
      error_at = fault_beats[0] ? cycle + 8 : cycle + 9;
      desc_beat_gap = 1;
      desc_hold = 1'b0;
      abort_at(error_at + k);
      check_race(what, k, error_at, 8'd2);
      expect_eq($sformatf("%s, abort at %0d: error cycle", what, k), desc_error_cycle, error_at);
      check_reg(RegSqHead, bad);

      desc_beat_gap = 0;
      desc_fault.delete(sq_base + DescSize * bad);
      expected.push_back('{cookie: ring[bad].cookie, status: 0, detail: 0, index: bad});
      wr(RegIrqStatus, 32'h7);
      wr(RegCtrl, 32'h1);
      wait_completions(1);
    end
  endtask

  // An abort swept across a completion write error, alone or beside a long job, which the
  // error leaves running and the abort kills. The response is released just after the falling
  // edge before its cycle and not given a due cycle, because the completion responder may see
  // the cycle count before or after that edge's increment.
  task automatic sweep_cpl_abort(input bit with_job);
    string what = with_job ? "entry error beside a job" : "entry error";
    for (int k = -2; k <= 3; k++) begin
      int unsigned error_at;
      wait_status(StBusy, 0);
      wr(RegIrqStatus, 32'h7);

      cpl_hold = 1'b1;
      cpl_fault_next = 1'b1;
      submit(random_desc(take_cookie()), plain(40));
      if (with_job) submit(random_desc(take_cookie()), plain(3000), 1'b1, 4);
      do begin
        @(negedge clk);
        #0.1;
      end while (cpl_writes.size() == 0 || (with_job && !(job_ctx[0].valid && job_ctx[1].valid)));
      cpl_writes[0].due = cycle;
      error_at = cycle + 8;
      fork
        begin
          to_cycle(error_at - 1);
          cpl_hold = 1'b0;
        end
        abort_at(error_at + k);
      join
      check_race(what, k, error_at, 8'd3);
      expect_eq($sformatf("%s, abort at %0d: error cycle", what, k), cpl_error_cycle, error_at);

      wr(RegIrqStatus, 32'h7);
      wr(RegCtrl, 32'h1);
    end
  endtask

  task automatic test_halt_races();
    int unsigned percent = ready_percent;
    ready_percent = 100;
    wait_status(StBusy, 0);
    wr(RegWdogLimit, 0);
    wr(RegCtrl, 32'h1);
    for (int with_job = 0; with_job < 2; with_job++) begin
      sweep_desc_abort(4'b0001, with_job);
      if (L16) begin
        sweep_desc_abort(4'b0010, with_job);
        sweep_desc_abort(4'b0011, with_job);
      end
      sweep_cpl_abort(with_job);
    end
    $display("halt races: aborts one cycle early %0d, same cycle %0d, later %0d, at the end %0d",
             abort_first_hits, tie_hits, kept_hits, end_hits);
    if (abort_first_hits == 0 || tie_hits == 0 || kept_hits == 0 || end_hits == 0) begin
      fail("the abort sweeps missed a boundary of the halt cause rule");
    end
    ready_percent = percent;
  endtask

  // watchdog rule
  //
  // At the engine's ports an activity input high in cycle y restarts the count in y+1, and with
  // nothing else restarting it the watchdog expires in y + limit + 3. A wait that begins in cycle
  // w follows a restart in w-1 and expires in w + limit + 1.
  int unsigned expiries;
  int unsigned start_cycle[Slots];
  int unsigned fetch_request_cycle;
  int unsigned cpl_request_cycle;
  int unsigned last_beat_cycle;
  int unsigned kill_rise[Slots];
  int unsigned irq_rise;

  function automatic behaviour_t stalled();
    behaviour_t b = plain(100);
    b.stall = 1'b1;
    b.quiet = 1'b1;
    return b;
  endfunction

  // one pulse on activity input 0 (read), 1 (write) or 2 (frame) in the given cycle
  task automatic pulse_at(input int unsigned target, input int unsigned input_index);
    if (cycle >= target) begin
      fail($sformatf("activity pulse for cycle %0d set up too late, in cycle %0d", target, cycle));
      return;
    end
    to_cycle(target);
    act_probe[input_index] = 1'b1;
    @(negedge clk);
    act_probe[input_index] = 1'b0;
  endtask

  // a register write whose access phase is in the given cycle
  task automatic write_at(input int unsigned target, input logic [11:0] addr,
                          input logic [31:0] data);
    logic [31:0] unused_data;
    logic        err;
    if (cycle + 1 >= target) begin
      fail($sformatf("write of 0x%03h for cycle %0d set up too late, in cycle %0d", addr, target,
                     cycle));
      return;
    end
    to_cycle(target - 1);
    apb_setup(1'b1, addr, data, 4'hf);
    #0.2;
    apb_complete(unused_data, err);
    if (err) fail($sformatf("write of 0x%03h answered with an error", addr));
  endtask

  // the completion response held until the given cycle
  task automatic respond_at(input int unsigned target);
    if (cycle + 1 >= target) begin
      fail($sformatf("response for cycle %0d set up too late, in cycle %0d", target, cycle));
      return;
    end
    to_cycle(target - 1);
    cpl_hold = 1'b0;
  endtask

  // just after the rising edge of this cycle, once the event records have seen it
  task automatic past_edge();
    @(posedge clk);
    #0.1;
  endtask

  task automatic wait_last_beat();
    do begin
      @(negedge clk);
      #0.1;
    end while (!(desc_rsp_valid && desc_rsp_last && !rsp_header));
  endtask

  // A stalled job, with the limit written during its descriptor's check, so that a slow fetch
  // cannot expire first.
  task automatic start_stalled(input longint unsigned cookie, input int unsigned limit,
                               input int unsigned status);
    submit(random_desc(cookie), stalled(), 1'b1, status);
    wait_last_beat();
    wr(RegWdogLimit, limit);
    wait_started(1);
  endtask

  task automatic wait_started(input int unsigned count);
    int unsigned t0 = cycle;
    while (running_jobs() < count && cycle - t0 < 5000) @(negedge clk);
    #0.1;
    if (running_jobs() < count) fail($sformatf("%0d jobs never started", count));
  endtask

  task automatic wait_running(input longint unsigned cookie);
    int s = slot_of(cookie);
    int unsigned t0 = cycle;
    while (!(jobs[s].active && jobs[s].cookie == cookie) && cycle - t0 < 5000) @(negedge clk);
    #0.1;
    if (!(jobs[s].active && jobs[s].cookie == cookie)) fail("job never started");
  endtask

  function automatic int unsigned running_jobs();
    int unsigned n = 0;
    for (int s = 0; s < Slots; s++) if (jobs[s].active) n++;
    return n;
  endfunction

  // descriptors take the slots in turn
  function automatic int slot_of(input longint unsigned cookie);
    return submitted_before[cookie] % Slots;
  endfunction

  int unsigned expiries_checked;

  task automatic expect_expiry(input string what, input int unsigned earlier,
                               input int unsigned expiry);
    expiries_checked++;
    expect_eq($sformatf("%s: expiries", what), expiries - earlier, 1);
    expect_eq($sformatf("%s: expiry cycle", what), wdog_cycle, expiry);
  endtask

  task automatic expect_no_expiry(input string what, input int unsigned earlier);
    expect_eq($sformatf("%s: expiries", what), expiries - earlier, 0);
  endtask

  // after the halt, with the watchdog off and the engine enabled again
  task automatic wdog_restart();
    wr(RegWdogLimit, 0);
    wr(RegIrqStatus, 32'h7);
    wr(RegCtrl, 32'h1);
  endtask

  // a stalled job, the limit written during its descriptor's check, expiring from its start
  task automatic wdog_from_start(input int unsigned limit);
    string what = $sformatf("limit %0d from the start", limit);
    longint unsigned cookie = take_cookie();
    int unsigned earlier;
    int unsigned expiry;
    int s;
    wait_status(StBusy, 0);
    wr(RegIrqStatus, 32'h7);
    submit(random_desc(cookie), stalled(), 1'b1, 5);
    wait_last_beat();
    wr(RegWdogLimit, limit);
    earlier = expiries;
    wait_started(1);
    s = slot_of(cookie);
    expiry = start_cycle[s] + limit + 1;
    wait_status(StHalted, StHalted, limit + 2000);
    expect_expiry(what, earlier, expiry);
    expect_eq($sformatf("%s: kill", what), kill_rise[s], expiry + 1);
    expect_eq($sformatf("%s: irq", what), irq_rise, expiry + 2);
    check_reg(RegHaltCause, 4);
    check_reg(RegIrqStatus, IrqDone | IrqHalt | IrqWdog);
    check_reg(RegCtrl, 0);
    wdog_restart();
  endtask

  // a descriptor held from its request, dropped at the expiry and fetched again after the halt,
  // which ends in the cycle after its last beat
  task automatic wdog_from_fetch(input int unsigned limit);
    string what = $sformatf("limit %0d from a fetch", limit);
    int unsigned bad;
    int unsigned earlier;
    int unsigned expiry;
    halt_record_t halt;
    wait_status(StBusy, 0);
    wr(RegIrqStatus, 32'h7);
    wr(RegWdogLimit, limit);
    earlier = expiries;
    desc_hold = 1'b1;
    bad = sq_tail_model;
    submit(random_desc(take_cookie()), plain(30), 1'b0);
    wait_fetch();
    past_edge();
    expiry = fetch_request_cycle + limit + 1;
    while (cycle < expiry + 3) @(negedge clk);
    fetches[0].due = cycle + 4;
    desc_hold = 1'b0;
    wait_status(StHalted, StHalted);
    expect_expiry(what, earlier, expiry);
    halt = halt_from(expiry);
    expect_eq($sformatf("%s: end of the halt", what), halt.end_cycle, last_beat_cycle + 1);
    check_reg(RegHaltCause, 4);
    check_reg(RegIrqStatus, IrqHalt | IrqWdog);
    check_reg(RegSqHead, bad);
    expected.push_back('{cookie: ring[bad].cookie, status: 0, detail: 0, index: bad});
    wdog_restart();
    wait_completions(1);
  endtask

  // A pulse whose restart falls in the cycle before the expiry moves it, and one whose restart
  // falls in the expiry cycle does not.
  task automatic wdog_from_pulse(input int unsigned limit, input int unsigned input_index,
                                 input bit late);
    string what = $sformatf("limit %0d from a %s pulse on input %0d", limit, late ? "late" : "last",
                            input_index);
    longint unsigned cookie = take_cookie();
    int unsigned earlier;
    int unsigned started;
    int unsigned pulse;
    int unsigned expiry;
    int s;
    wait_status(StBusy, 0);
    wr(RegIrqStatus, 32'h7);
    submit(random_desc(cookie), stalled(), 1'b1, 5);
    wait_last_beat();
    started = cycle + CheckCycles;
    wr(RegWdogLimit, limit);
    earlier = expiries;
    pulse = started + limit - 1 + late;
    pulse_at(pulse, input_index);
    expiry = late ? started + limit + 1 : pulse + limit + 3;
    wait_status(StHalted, StHalted);
    s = slot_of(cookie);
    expect_eq($sformatf("%s: start", what), start_cycle[s], started);
    expect_expiry(what, earlier, expiry);
    expect_eq($sformatf("%s: kill", what), kill_rise[s], expiry + 1);
    check_reg(RegHaltCause, 4);
    wdog_restart();
  endtask

  task automatic sweep_wdog_expiry();
    int unsigned limits[$] = '{1, 2, 3, 7, 40, 65535, 65536, 65537};
    int unsigned enable;
    rd(RegIrqEnable, enable);
    wr(RegIrqEnable, IrqWdog);
    foreach (limits[i]) begin
      wdog_from_start(limits[i]);
      if (limits[i] < 1000) begin
        wr(RegIrqEnable, 0);
        wdog_from_fetch(limits[i]);
        wdog_from_pulse(limits[i], i % 3, 1'b0);
        wdog_from_pulse(limits[i], (i + 1) % 3, 1'b1);
        wr(RegIrqEnable, IrqWdog);
      end
    end
    wr(RegIrqEnable, enable);
  endtask

  // A limit written in access cycle c applies from the first restart after c, and a limit of 0
  // prevents every expiry from c+2 on. A job kept from expiring is then timed out by a short limit
  // written later.
  task automatic sweep_wdog_limit_write();
    localparam int unsigned First = 30;
    localparam int unsigned Second = 12;
    for (int k = -1; k <= 2; k++) begin
      string what = $sformatf("limit written %0d cycles after a pulse", k);
      longint unsigned cookie = take_cookie();
      int unsigned earlier;
      int unsigned pulse;
      int unsigned expiry;
      int s;
      wait_status(StBusy, 0);
      wr(RegIrqStatus, 32'h7);
      start_stalled(cookie, First, 5);
      s = slot_of(cookie);
      earlier = expiries;
      pulse = start_cycle[s] + 10;
      fork
        pulse_at(pulse, 0);
        write_at(pulse + k, RegWdogLimit, Second);
      join
      expiry = pulse + (k <= 0 ? Second : First) + 3;
      wait_status(StHalted, StHalted);
      expect_expiry(what, earlier, expiry);
      wdog_restart();
    end
    for (int k = -3; k <= -1; k++) begin
      string what = $sformatf("limit 0 written %0d cycles from the expiry", k);
      longint unsigned cookie = take_cookie();
      int unsigned earlier;
      int unsigned expiry;
      int unsigned pulse;
      int s;
      wait_status(StBusy, 0);
      wr(RegIrqStatus, 32'h7);
      start_stalled(cookie, First, 5);
      s = slot_of(cookie);
      earlier = expiries;
      expiry = start_cycle[s] + First + 1;
      write_at(expiry + k, RegWdogLimit, 0);
      if (k >= -1) begin
        wait_status(StHalted, StHalted);
        expect_expiry(what, earlier, expiry);
      end else begin
        repeat (3 * First) @(negedge clk);
        expect_no_expiry(what, earlier);
        check_reg(RegStatus, StEnabled | StBusy | (32'd1 << 8), 32'h3ff);
        wr(RegWdogLimit, 5);
        pulse = cycle + 4;
        pulse_at(pulse, 2);
        wait_status(StHalted, StHalted);
        expect_expiry({what, ", then limit 5"}, earlier, pulse + 8);
      end
      check_reg(RegHaltCause, 4);
      wdog_restart();
    end
  endtask

  // An abort swept across the expiry: a job aborted before it keeps status 0x04 and still lets the
  // watchdog expire, one aborted in or after it times out.
  task automatic sweep_wdog_abort();
    localparam int unsigned Limit = 20;
    for (int k = -2; k <= 2; k++) begin
      string what = $sformatf("abort at %0d from the expiry", k);
      longint unsigned cookie = take_cookie();
      int unsigned killed;
      int unsigned earlier;
      int unsigned pulse;
      int unsigned expiry;
      int s;
      wait_status(StBusy, 0);
      wr(RegIrqStatus, 32'h7);
      start_stalled(cookie, Limit, k < 0 ? 4 : 5);
      s = slot_of(cookie);
      earlier = expiries;
      pulse = start_cycle[s] + 5;
      expiry = pulse + Limit + 3;
      fork
        pulse_at(pulse, 1);
        abort_at(expiry + k);
      join
      wait_status(StHalted, StHalted);
      expect_expiry(what, earlier, expiry);
      killed = k < 0 ? expiry + k + 1 : expiry + 1;
      expect_eq($sformatf("%s: kill", what), kill_rise[s], killed);
      check_reg(RegHaltCause, k < 0 ? 1 : 4);
      check_reg(RegIrqStatus, k < 0 ? IrqDone | IrqWdog : IrqDone | IrqHalt | IrqWdog);
      wdog_restart();
    end
  endtask

  // The end of a watchdog halt, in the cycle after the response to the last entry, with a write
  // of CTRL.ENABLE = 1 swept across it
  int unsigned status_before_end;
  int unsigned status_at_end;

  task automatic sweep_wdog_halt_end();
    localparam int unsigned Limit = 20;
    int unsigned enable;
    rd(RegIrqEnable, enable);
    wr(RegIrqEnable, IrqHalt);
    for (int k = -2; k <= 1; k++) begin
      string what = $sformatf("enable at %0d from the end of the halt", k);
      longint unsigned cookie = take_cookie();
      int unsigned earlier;
      int unsigned expiry;
      int unsigned response;
      halt_record_t halt;
      logic [31:0] data;
      int s;
      wait_status(StBusy, 0);
      wr(RegIrqStatus, 32'h7);
      cpl_hold = 1'b1;
      start_stalled(cookie, Limit, 5);
      s = slot_of(cookie);
      earlier = expiries;
      expiry = start_cycle[s] + Limit + 1;
      while (cpl_writes.size() == 0) @(negedge clk);
      cpl_writes[0].due = cycle;
      response = cycle + 6;
      fork
        respond_at(response);
        write_at(response + 1 + k, RegCtrl, 32'h1);
      join
      repeat (4) @(negedge clk);
      expect_expiry(what, earlier, expiry);
      halt = halt_from(expiry);
      expect_eq($sformatf("%s: end of the halt", what), halt.end_cycle, response + 1);
      expect_eq($sformatf("%s: STATUS before the end", what), status_before_end & 32'h3ff,
                StHung | StStopping | StBusy | (32'd1 << 8));
      expect_eq($sformatf("%s: STATUS at the end", what), status_at_end & 32'h3ff, StHalted);
      expect_eq($sformatf("%s: irq", what), irq_rise, response + 3);
      check_reg(RegHaltCause, 4);
      check_reg(RegIrqStatus, IrqDone | IrqHalt | IrqWdog);
      rd(RegCtrl, data);
      expect_eq($sformatf("%s: ENABLE", what), data, k < 0 ? 0 : 1);
      check_reg(RegStatus, k < 0 ? StHalted : StEnabled, 32'h3ff);
      wr(RegWdogLimit, 0);
      wr(RegIrqStatus, 32'h7);
      if (k < 0) wr(RegCtrl, 32'h1);
    end
    wr(RegIrqEnable, enable);
  endtask

  // A descriptor read error swept across the expiry, alone or beside a stalled job. The read
  // DMA's pulse with each beat is given, so a beat restarts the count.
  int unsigned wdog_tie_hits;

  task automatic sweep_wdog_desc(input bit with_job);
    localparam int unsigned Limit = 40;
    for (int k = -2; k <= 2; k++) begin
      string what = $sformatf("descriptor error at %0d from the expiry%s", k,
                              with_job ? " beside a job" : "");
      int unsigned bad;
      int unsigned earlier;
      int unsigned expiry;
      int unsigned error_at;
      int unsigned pulse;
      logic [7:0] cause;
      wait_status(StBusy, 0);
      wr(RegIrqStatus, 32'h7);
      desc_act = 1'b1;
      desc_beat_gap = 1;
      if (with_job) begin
        submit(random_desc(take_cookie()), stalled(), 1'b1, 5);
        wait_last_beat();
      end
      wr(RegWdogLimit, Limit);
      desc_hold = 1'b1;
      bad = sq_tail_model;
      desc_fault[sq_base+DescSize*bad] = 4'b0001;
      submit(random_desc(take_cookie()), plain(30), 1'b0);
      wait_fetch();
      past_edge();
      earlier = expiries;
      if (with_job) begin
        pulse = fetch_request_cycle + 5;
        expiry = pulse + Limit + 3;
        fork
          pulse_at(pulse, 2);
        join_none
      end else begin
        expiry = fetch_request_cycle + Limit + 1;
      end
      error_at = expiry + k;
      fetches[0].due = error_at;
      desc_hold = 1'b0;
      wait fork;
      wait_status(StHalted, StHalted);
      expect_eq($sformatf("%s: error cycle", what), desc_error_cycle, error_at);
      if (k <= -2) begin
        if (with_job)
          expect_expiry({what, ", expiry after the beats"}, earlier, error_at + Beats + Limit + 2);
        else expect_no_expiry(what, earlier);
        cause = 2;
      end else begin
        expect_expiry(what, earlier, expiry);
        if (k == -1) cause = (with_job || Beats > 1) ? 2 : 4;
        else cause = 4;
      end
      if (k == 0) wdog_tie_hits++;
      check_reg(RegHaltCause, cause);
      check_reg(RegIrqStatus, (with_job ? IrqDone : 0) | IrqHalt |
                (k <= -2 && !with_job ? 0 : IrqWdog));
      check_reg(RegSqHead, bad);
      $display("%s: HALT_CAUSE %0d", what, cause);

      desc_act = 1'b0;
      desc_beat_gap = 0;
      desc_fault.delete(sq_base + DescSize * bad);
      expected.push_back('{cookie: ring[bad].cookie, status: 0, detail: 0, index: bad});
      wdog_restart();
      wait_completions(1);
    end
  endtask

  // A completion write error swept across the expiry, alone or beside a stalled job. The write
  // DMA's pulse in the cycle before each response is given, so a response restarts the count.
  task automatic sweep_wdog_cpl(input bit with_job);
    localparam int unsigned Limit = 120;
    for (int k = -2; k <= 2; k++) begin
      string what = $sformatf("entry error at %0d from the expiry%s", k,
                              with_job ? " beside a job" : "");
      int unsigned earlier;
      int unsigned expiry;
      int unsigned error_at;
      int unsigned pulse;
      wait_status(StBusy, 0);
      wr(RegIrqStatus, 32'h7);
      if (!with_job) wr(RegWdogLimit, Limit);
      cpl_hold = 1'b1;
      cpl_fault_next = 1'b1;
      begin
        behaviour_t b = plain(20);
        b.quiet = 1'b1;
        submit(random_desc(take_cookie()), b);
      end
      if (with_job) begin
        longint unsigned cookie = take_cookie();
        submit(random_desc(cookie), stalled(), 1'b1, 5);
        wait_running(cookie);
      end
      while (cpl_writes.size() == 0) @(negedge clk);
      past_edge();
      earlier = expiries;
      if (with_job) begin
        wr(RegWdogLimit, Limit);
        pulse = cycle + 3;
        expiry = pulse + Limit + 3;
        pulse_at(pulse, 0);
      end else begin
        expiry = cpl_request_cycle + Limit + 1;
      end
      cpl_writes[0].due = cycle;
      error_at = expiry + k;
      fork
        pulse_at(error_at - 1, 1);
        respond_at(error_at);
      join
      wait_status(StHalted, StHalted);
      expect_eq($sformatf("%s: error cycle", what), cpl_error_cycle, error_at);
      if (k < 0) begin
        if (with_job) expect_expiry({what, ", expiry after the response"}, earlier,
                                    error_at + Limit + 2);
        else expect_no_expiry(what, earlier);
      end else begin
        expect_expiry(what, earlier, expiry);
      end
      check_reg(RegHaltCause, k < 0 ? 3 : 4);
      check_reg(RegIrqStatus, (with_job ? IrqDone : 0) | IrqHalt |
                (k < 0 && !with_job ? 0 : IrqWdog));
      $display("%s: HALT_CAUSE %0d", what, k < 0 ? 3 : 4);
      wdog_restart();
    end
  endtask

  // A job that finishes around the expiry beside a stalled one, and a read error of that job
  // around it. A job is finished from the second cycle after the units report it done, and a
  // read error counts in the cycle after its input, which comes with a read pulse.
  task automatic sweep_wdog_finish();
    localparam int unsigned Limit = 120;
    for (int read_error = 0; read_error < 2; read_error++) begin
      for (int k = -1; k <= 1; k++) begin
        string what = $sformatf("%s at %0d from the expiry", read_error ? "read error" : "finish",
                                k);
        longint unsigned first = take_cookie();
        int unsigned earlier;
        int unsigned expiry;
        int unsigned pulse;
        int unsigned status;
        int s;
        if (read_error) status = k <= 0 ? 2 : 5;
        else status = k <= 0 ? 0 : 5;
        wait_status(StBusy, 0);
        wr(RegIrqStatus, 32'h7);
        submit(random_desc(first), stalled(), 1'b1, status);
        submit(random_desc(take_cookie()), stalled(), 1'b1, 5);
        wait_started(2);
        wr(RegWdogLimit, Limit);
        s = slot_of(first);
        earlier = expiries;
        pulse = cycle + 3;
        expiry = pulse + Limit + 3;
        pulse_at(pulse, 2);
        if (read_error) begin
          to_cycle(expiry + k - 1);
          rd_err_probe[s] = 1'b1;
          act_probe[0] = 1'b1;
          @(negedge clk);
          rd_err_probe[s] = 1'b0;
          act_probe[0] = 1'b0;
        end else begin
          to_cycle(expiry + k - 3);
          jobs[s].b.stall = 1'b0;
          jobs[s].b.duration = 0;
        end
        wait_status(StHalted, StHalted);
        if (read_error && k < 0) begin
          expect_expiry({what, ", expiry after the error"}, earlier, expiry + k + Limit + 2);
        end else begin
          expect_expiry(what, earlier, expiry);
        end
        check_reg(RegHaltCause, 4);
        wdog_restart();
      end
    end
  endtask

  task automatic test_watchdog_rule();
    int unsigned percent = ready_percent;
    ready_percent = 100;
    wait_status(StBusy, 0);
    wr(RegWdogLimit, 0);
    wr(RegCtrl, 32'h1);
    sweep_wdog_expiry();
    sweep_wdog_limit_write();
    sweep_wdog_abort();
    sweep_wdog_halt_end();
    for (int with_job = 0; with_job < 2; with_job++) begin
      sweep_wdog_desc(with_job);
      sweep_wdog_cpl(with_job);
    end
    sweep_wdog_finish();
    if (wdog_tie_hits == 0) fail("no descriptor read error in the cycle of a watchdog expiry");
    $display("watchdog rule: %0d expiries in their cycles, of %0d in all", expiries_checked,
             expiries);
    ready_percent = percent;
  endtask

  initial begin
    // an edge on the reset, so that a random initial state is cleared as well
    apb_req = '0;
    probe_base = '0;
    probe_index = '0;
    rst_n = 1'b1;
    #0.5;
    pulse_reset(3);
    test_reset_access();
    test_registers();
    test_normal(12);
    test_desc_errors();
    if (L16) begin
      test_l16_sq_base();
      test_l16_users();
      test_l16_overlap();
      test_l16_reserved();
      test_l16_ring_page();
    end
    test_interference();
    test_saturation();
    test_cq_full();
    test_abort();
    test_idle_abort();
    test_watchdog();
    test_idle_watchdog();
    test_fetch_error();
    if (L16) begin
      test_fetch_error(4'b0010);
      test_fetch_error(4'b0011);
    end
    test_cpl_error();
    test_hang_and_reset();
    clear_ring_model();
    init_rings();
    test_ring_probe();
    test_ring_base_timing();
    test_channel_sets();
    if (Soft) begin
      test_soft_prior_base();
      test_soft_header();
      test_soft_header_error();
      test_soft_loadings();
      test_soft_mixed();
      test_soft_stops();
      test_soft_reset();
      if (soft_starts == 0) fail("no soft-input job started");
      $display("soft-input jobs: %0d started, each %0d to %0d cycles after its header beat",
               soft_starts, soft_start_min, soft_start_max);
    end else begin
      test_soft_rejected();
    end
    test_halt_races();
    test_watchdog_rule();
    if (expected.size() != 0)
      fail($sformatf("%0d expected entries never written", expected.size()));
    if (checks_passed == 0 || checks_failed == 0)
      fail($sformatf(
           "check time measured on %0d passed and %0d failed descriptors",
           checks_passed,
           checks_failed
           ));
    $display(
        "descriptor checks: %0d passed and %0d failed, each decided %0d cycles after its last beat",
        checks_passed, checks_failed, CheckCycles);
    if (errors == 0) begin
      $display("TEST PASSED (%s, %0d completions)", L16 ? "L16" : Fr1 ? "FR1" : "FR2", completions);
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

  initial begin
    #10_000_000;
    $display("TEST FAILED (time-out)");
    $fatal(1, "global time-out");
  end

  // STATUS as a read set up in this cycle would return it: STOPPING and HUNG
  // only while a slot is in use or a fetch is outstanding, and never with HALTED
  always @(posedge clk) begin
    if (rst_n) begin
      automatic logic [31:0] status = dut.status_word;
      if ((status & (StStopping | StHung)) != 0 && (status & StBusy) == 0) begin
        fail($sformatf("STATUS 0x%0h: stopping or hung while idle", status));
      end
      if ((status & StStopping) != 0 && (status & StHalted) != 0) begin
        fail($sformatf("STATUS 0x%0h: stopping and halted", status));
      end
    end
  end

  // SQ_HEAD advances, and job_start of a passed descriptor pulses, exactly CheckCycles after the
  // last beat. A software write of SQ_HEAD moves it as well, so the change after one is skipped.
  // A descriptor dropped in its check leaves the head as it is and its record is overwritten by
  // the next fetch.
  always @(posedge clk) begin
    if (!rst_n) begin
      check_pending = 1'b0;
      header_pending = 1'b0;
      check_head_write = 1'b0;
      check_head = dut.sq_head_q;
    end else begin
      check_edges++;
      if (dut.sq_head_q != check_head) begin
        if (check_head_write) begin
          check_pending = 1'b0;
        end else if (!check_pending) begin
          fail("SQ_HEAD advanced without a checked descriptor");
        end else begin
          expect_eq("cycles from a descriptor's last beat to SQ_HEAD",
                    check_edges - check_last_beat, CheckCycles);
          if (job_start.valid) begin
            checks_passed++;
          end else if (rules::soft_of(
                  ring[check_head]
              ) && rules::ref_check(
                  ring[check_head]
              ) == 0) begin
            checks_passed++;
          end else begin
            checks_failed++;
          end
          check_pending = 1'b0;
        end
        if (job_start.valid && started_soft()) fail("a soft-input job started before its header");
      end else if (job_start.valid && started_soft()) begin
        if (!header_pending) begin
          fail("a soft-input job started without a header beat");
        end else begin
          soft_starts++;
          if (check_edges - header_edge < soft_start_min)
            soft_start_min = check_edges - header_edge;
          if (check_edges - header_edge > soft_start_max)
            soft_start_max = check_edges - header_edge;
          if (check_edges - header_edge != StartAfterHeader) begin
            fail($sformatf(
                 "a soft-input job started %0d cycles after its header beat, not %0d",
                 check_edges - header_edge, StartAfterHeader
                 ));
          end
        end
        header_pending = 1'b0;
      end else if (job_start.valid) begin
        fail("job_start without SQ_HEAD advancing");
      end
      if (desc_rsp_valid && rsp_header) begin
        header_pending = !desc_rsp_err;
        header_edge = check_edges;
      end
      check_head = dut.sq_head_q;
      check_head_write = apb_req.psel && apb_req.penable && apb_req.pwrite &&
          apb_req.paddr[11:0] == RegSqHead;
      if (desc_rsp_valid && desc_rsp_last && !desc_rsp_err && !rsp_header) begin
        check_pending   = 1'b1;
        check_last_beat = check_edges;
      end
    end
  end

  // The rule's model comes after every other process, so that their random streams stay as
  // they were.
  always @(posedge clk) begin
    if (!rst_n) begin
      rule_in_halt = 1'b0;
      rule_cause = 8'd0;
      rule_desc_failed = 1'b0;
    end else begin
      automatic bit abort_now = apb_req.psel && apb_req.penable && apb_req.pwrite &&
          apb_rsp.pready && apb_req.paddr[11:0] == RegCtrl && apb_req.pstrb[0] &&
          apb_req.pwdata[1];
      automatic bit desc_beat_now = desc_rsp_valid && !rsp_header;
      automatic bit desc_error_now = desc_beat_now && desc_rsp_err && !rule_desc_failed;
      automatic bit cpl_error_now = cpl_rsp_valid && cpl_rsp_err;
      automatic bit wdog_now = dut.wdog_expire;

      if (dut.halt_cause_q !== rule_cause) begin
        fail($sformatf(
             "cycle %0d: HALT_CAUSE %0d, the rule gives %0d", cycle, dut.halt_cause_q, rule_cause));
      end

      if (rule_in_halt && (dut.status_word & StHalted) != 0) begin
        rule_in_halt = 1'b0;
        halt_log[halt_log.size()-1].end_cycle = cycle;
      end
      if (!rule_in_halt && (abort_now || desc_error_now || cpl_error_now || wdog_now)) begin
        rule_in_halt = 1'b1;
        rule_cause   = wdog_now ? 8'd4 : desc_error_now ? 8'd2 : cpl_error_now ? 8'd3 : 8'd1;
        halt_log.push_back('{begin_cycle: cycle, end_cycle: 0, cause: rule_cause});
      end

      if (desc_beat_now) rule_desc_failed = !desc_rsp_last && (rule_desc_failed || desc_rsp_err);
      if (abort_now) abort_cycle = cycle;
      if (desc_error_now) desc_error_cycle = cycle;
      if (cpl_error_now) cpl_error_cycle = cycle;
      if (wdog_now) wdog_cycle = cycle;
    end
  end

  // events of the watchdog rule, recorded after every other process
  logic [Slots-1:0] kill_seen;
  logic             irq_seen;
  logic             desc_req_seen;
  logic             cpl_req_seen;
  logic [     31:0] status_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      kill_seen = '0;
      irq_seen = 1'b0;
      desc_req_seen = 1'b0;
      cpl_req_seen = 1'b0;
      status_seen = '0;
    end else begin
      if (dut.wdog_expire) expiries++;
      if (job_start.valid) start_cycle[job_start.slot] = cycle;
      if (desc_req_valid && !desc_req_seen) fetch_request_cycle = cycle;
      if (cpl_req_valid && !cpl_req_seen) cpl_request_cycle = cycle;
      if (desc_rsp_valid && desc_rsp_last) last_beat_cycle = cycle;
      for (int s = 0; s < Slots; s++) if (kill[s] && !kill_seen[s]) kill_rise[s] = cycle;
      if (irq && !irq_seen) irq_rise = cycle;
      if ((dut.status_word & StHalted) != 0 && (status_seen & StHalted) == 0) begin
        status_at_end = dut.status_word;
        status_before_end = status_seen;
      end
      kill_seen = kill;
      irq_seen = irq;
      desc_req_seen = desc_req_valid;
      cpl_req_seen = cpl_req_valid;
      status_seen = dut.status_word;
    end
  end

endmodule
