module lup_job_engine
  import lup_pkg::*;
#(
  parameter cfg_t Cfg = CfgFr2,
  parameter int unsigned NumStats = Bpus + 3,
  parameter type apb_req_t = lup_pkg::apb_req_t,
  parameter type apb_rsp_t = lup_pkg::apb_rsp_t
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  apb_req_t                         apb_req_i,
  output apb_rsp_t                         apb_rsp_o,
  output logic                             irq_o,
  output logic                             desc_req_valid_o,
  input  logic                             desc_req_ready_i,
  output addr_t                            desc_req_addr_o,
  output logic                             desc_req_header_o,
  input  logic                             desc_rsp_valid_i,
  input  logic           [RdDataWidth-1:0] desc_rsp_data_i,
  input  logic                             desc_rsp_err_i,
  input  logic                             desc_rsp_last_i,
  output job_ctx_array_t                   job_ctx_o,
  output job_start_t                       job_start_o,
  output logic           [      Slots-1:0] kill_o,
  input  logic           [      Slots-1:0] rd_busy_i,
  input  logic           [      Slots-1:0] rd_err_i,
  input  logic           [      Slots-1:0] feeder_busy_i,
  input  logic           [      Slots-1:0] bpu_busy_i,
  input  logic           [      Slots-1:0] ipu_busy_i,
  input  logic           [      Slots-1:0] wr_eoj_i,
  input  logic           [      Slots-1:0] wr_idle_i,
  input  logic           [      Slots-1:0] wr_err_i,
  output logic                             cpl_req_valid_o,
  input  logic                             cpl_req_ready_i,
  output cpl_req_t                         cpl_req_o,
  input  logic                             cpl_rsp_valid_i,
  input  logic                             cpl_rsp_err_i,
  output logic                             cpl_hold_o,
  input  logic                             act_rd_i,
  input  logic                             act_wr_i,
  input  logic                             act_frame_i,
  input  stat_inc_t      [   NumStats-1:0] stats_i
);

  localparam int unsigned WordWidth = ApbDataWidth;
  localparam int unsigned ByteWidth = 8;
  localparam int unsigned DescAlign = $clog2(DescriptorBytes);

  // interrupt bits
  localparam int unsigned IrqWidth = 3;
  localparam int unsigned IrqDone = 0;
  localparam int unsigned IrqHalt = 1;
  localparam int unsigned IrqWdog = 2;

  // status register fields
  localparam int unsigned StatusEnabledBit = 0;
  localparam int unsigned StatusBusyBit = 1;
  localparam int unsigned StatusStoppingBit = 2;
  localparam int unsigned StatusHaltedBit = 3;
  localparam int unsigned StatusHungBit = 4;
  localparam int unsigned StatusCqFullBit = 5;
  localparam int unsigned StatusSlotsLsb = 8;
  localparam int unsigned SlotCountWidth = $clog2(Slots + 1);

  // a started slot ignores its free condition until the units have seen
  // job_start, and a finished slot waits for the statistics pipeline to drain
  localparam int unsigned TimerWidth = 3;
  localparam logic [TimerWidth-1:0] SettleCycles = 3'd4;
  localparam logic [TimerWidth-1:0] FlushCycles = 3'd6;

  typedef enum logic [ByteWidth-1:0] {
    HaltNone     = 8'd0,
    HaltAbort    = 8'd1,
    HaltDescRead = 8'd2,
    HaltCplWrite = 8'd3,
    HaltWatchdog = 8'd4
  } halt_cause_e;

  // A soft-input job reads its prior header after its descriptor, through the
  // same request path, and its slot waits in SlotHeader until the header passes.
  typedef enum logic [2:0] {
    FetchIdle,
    FetchReq,
    FetchWait,
    FetchCheck,
    FetchHeaderReq,
    FetchHeaderWait,
    FetchHeaderCheck
  } fetch_state_e;

  typedef enum logic [2:0] {
    SlotFree,
    SlotRun,
    SlotFlush,
    SlotDone,
    SlotHeader
  } slot_state_e;

  // registered unit status
  logic [Slots-1:0] rd_busy_q;
  logic [Slots-1:0] rd_err_q;
  logic [Slots-1:0] feeder_busy_q;
  logic [Slots-1:0] bpu_busy_q;
  logic [Slots-1:0] ipu_busy_q;
  logic [Slots-1:0] wr_eoj_q;
  logic [Slots-1:0] wr_idle_q;
  logic [Slots-1:0] wr_err_q;
  logic             act_q;
  logic [Slots-1:0] free_cond;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_busy_q <= '0;
      rd_err_q <= '0;
      feeder_busy_q <= '0;
      bpu_busy_q <= '0;
      ipu_busy_q <= '0;
      wr_eoj_q <= '0;
      wr_idle_q <= '0;
      wr_err_q <= '0;
      act_q <= 1'b0;
    end else begin
      rd_busy_q <= rd_busy_i;
      rd_err_q <= rd_err_i;
      feeder_busy_q <= feeder_busy_i;
      bpu_busy_q <= bpu_busy_i;
      ipu_busy_q <= ipu_busy_i;
      wr_eoj_q <= wr_eoj_i;
      wr_idle_q <= wr_idle_i;
      wr_err_q <= wr_err_i;
      act_q <= act_rd_i || act_wr_i || act_frame_i;
    end
  end

  assign free_cond = ~rd_busy_q & ~feeder_busy_q & ~bpu_busy_q & ~ipu_busy_q & wr_eoj_q & wr_idle_q;

  // register file
  addr_t                          sq_base;
  addr_t                          cq_base;
  logic        [RingIdxWidth-1:0] sq_tail;
  logic        [RingIdxWidth-1:0] cq_head;
  logic        [   WordWidth-1:0] wdog_limit;
  logic        [    IrqWidth-1:0] irq_enable;
  logic                           ctrl_write;
  logic                           ctrl_enable;
  logic                           abort;
  logic        [    IrqWidth-1:0] irq_clear;
  logic                           sq_head_write;
  logic                           cq_tail_write;
  logic        [RingIdxWidth-1:0] index_wdata;
  logic                           locked;
  logic        [   WordWidth-1:0] ctrl_word;
  logic        [   WordWidth-1:0] status_word;
  logic        [RingIdxWidth-1:0] cq_tail;
  logic        [   WordWidth-1:0] last_status;
  logic        [   StatWidth-1:0] last_saturations;
  logic        [   StatWidth-1:0] last_floors;
  logic        [   StatWidth-1:0] last_gated;
  logic        [   StatWidth-1:0] last_sequence;
  logic        [ CookieWidth-1:0] last_cookie;

  logic                           enable_q;
  logic                           stopping_q;
  logic                           halted_q;
  logic                           hung_q;
  halt_cause_e                    halt_cause_q;
  logic        [    IrqWidth-1:0] irq_status_q;
  logic                           irq_q;
  logic        [RingIdxWidth-1:0] sq_head_q;

  lup_job_engine_regs #(
    .Cfg      (Cfg),
    .apb_req_t(apb_req_t),
    .apb_rsp_t(apb_rsp_t),
    .IrqWidth (IrqWidth)
  ) u_regs (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .apb_req_i         (apb_req_i),
    .apb_rsp_o         (apb_rsp_o),
    .sq_base_o         (sq_base),
    .cq_base_o         (cq_base),
    .sq_tail_o         (sq_tail),
    .cq_head_o         (cq_head),
    .wdog_limit_o      (wdog_limit),
    .irq_enable_o      (irq_enable),
    .ctrl_write_o      (ctrl_write),
    .ctrl_enable_o     (ctrl_enable),
    .abort_o           (abort),
    .irq_clear_o       (irq_clear),
    .sq_head_write_o   (sq_head_write),
    .cq_tail_write_o   (cq_tail_write),
    .index_wdata_o     (index_wdata),
    .locked_i          (locked),
    .ctrl_i            (ctrl_word),
    .status_i          (status_word),
    .irq_status_i      (WordWidth'(irq_status_q)),
    .halt_cause_i      (WordWidth'(halt_cause_q)),
    .sq_head_i         (sq_head_q),
    .cq_tail_i         (cq_tail),
    .last_status_i     (last_status),
    .last_saturations_i(last_saturations),
    .last_floors_i     (last_floors),
    .last_gated_i      (last_gated),
    .last_sequence_i   (last_sequence),
    .last_cookie_i     (last_cookie)
  );

  // descriptor checks
  logic        check_load;
  logic        check_start;
  logic        check_cancel;
  logic        check_busy;
  logic        check_done;
  desc_error_e check_error;
  job_ctx_t    check_ctx;

  lup_job_engine_check #(
    .Cfg(Cfg)
  ) u_check (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .load_i  (check_load),
    .start_i (check_start),
    .desc_i  (desc_rsp_data_i),
    .cancel_i(check_cancel),
    .busy_o  (check_busy),
    .done_o  (check_done),
    .error_o (check_error),
    .ctx_o   (check_ctx)
  );

  // prior header check and loadings
  logic                            header_beat;
  logic                            header_start;
  logic                            header_read_error;
  logic                            prior_busy;
  logic                            prior_done;
  logic                            prior_error;
  logic [Users-1:0][LoadWidth-1:0] prior_loading;

  lup_job_engine_prior u_prior (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .start_i  (header_start),
    .header_i (desc_rsp_data_i),
    .users_i  (check_ctx.users),
    .noise_i  (check_ctx.noise_var),
    .busy_o   (prior_busy),
    .done_o   (prior_done),
    .error_o  (prior_error),
    .loading_o(prior_loading)
  );

  // statistics
  logic [Slots-1:0]                stats_clear;
  logic [Slots-1:0][StatWidth-1:0] saturations;
  logic [Slots-1:0][StatWidth-1:0] floors;
  logic [Slots-1:0][StatWidth-1:0] gated;

  lup_job_engine_stats #(
    .NumStats(NumStats)
  ) u_stats (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .stats_i      (stats_i),
    .clear_i      (stats_clear),
    .saturations_o(saturations),
    .floors_o     (floors),
    .gated_o      (gated)
  );

  // slot and stream state
  slot_state_e    [         Slots-1:0]                   slot_state_q;
  logic           [         Slots-1:0][  TimerWidth-1:0] slot_timer_q;
  logic           [         Slots-1:0]                   kill_q;
  job_status_e    [         Slots-1:0]                   slot_status_q;
  desc_error_e    [         Slots-1:0]                   slot_detail_q;
  logic           [         Slots-1:0][RingIdxWidth-1:0] slot_index_q;
  logic           [         Slots-1:0][ CookieWidth-1:0] slot_cookie_q;
  job_ctx_array_t                                        job_ctx_q;
  job_start_t                                            job_start_q;
  slot_t                                                 alloc_slot_q;
  slot_t                                                 cpl_slot;

  fetch_state_e                                          fetch_state_q;
  logic                                                  drop_q;
  addr_t                                                 desc_addr_q;
  slot_t                                                 header_slot_q;
  logic                                                  header_end;
  logic                                                  header_pass;

  // engine events
  logic                                                  all_free;
  logic                                                  any_run;
  logic                                                  busy;
  logic                                                  can_fetch;
  addr_t                                                 desc_addr;
  logic                                                  desc_addr_settled;
  logic                                                  fetch_error;
  logic                                                  cq_full;
  logic                                                  cpl_busy;
  logic                                                  cpl_blocked;
  logic                                                  cpl_response;
  logic                                                  cpl_ok;
  logic                                                  cpl_error;
  logic                                                  wdog_armed;
  logic                                                  wdog_expire;
  logic                                                  stop;
  logic                                                  allocate;
  logic                                                  allocate_ok;
  logic                                                  allocate_run;
  logic                                                  allocate_header;
  halt_cause_e                                           stop_cause;
  logic           [SlotCountWidth-1:0]                   slots_in_use;

  always_comb begin
    all_free = 1'b1;
    any_run = 1'b0;
    slots_in_use = '0;
    for (int s = 0; s < Slots; s++) begin
      if (slot_state_q[s] != SlotFree) begin
        all_free = 1'b0;
        slots_in_use = slots_in_use + 1'b1;
      end
      if (slot_state_q[s] == SlotRun) begin
        any_run = 1'b1;
      end
    end
  end

  assign busy   = (fetch_state_q != FetchIdle) || !all_free;
  assign locked = enable_q || busy;

  // a descriptor arrives in DescBeats beats, and only the last one ends the wait
  logic desc_beat;
  logic desc_last;

  assign desc_beat = (fetch_state_q == FetchWait) && desc_rsp_valid_i;
  if (DescBeats > 1) begin : g_desc_burst
    assign desc_last = desc_beat && desc_rsp_last_i;

    header_one_beat_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_rsp_valid_i && fetch_state_q == FetchHeaderWait |-> desc_rsp_last_i);
  end else begin : g_desc_beat
    assign desc_last = desc_beat;

    logic unused_desc_last;
    assign unused_desc_last = desc_rsp_last_i;
  end

  assign fetch_error = desc_beat && desc_rsp_err_i && !drop_q;

  // the header is one beat in every build
  assign header_beat = (fetch_state_q == FetchHeaderWait) && desc_rsp_valid_i;
  assign header_start = header_beat && !desc_rsp_err_i;
  assign header_read_error = header_beat && desc_rsp_err_i;
  assign header_end = header_read_error || ((fetch_state_q == FetchHeaderCheck) && prior_done);
  assign header_pass = (fetch_state_q == FetchHeaderCheck) && prior_done && !prior_error;

  // watchdog
  assign wdog_armed = (any_run || (fetch_state_q == FetchReq) || (fetch_state_q == FetchWait) ||
      (fetch_state_q == FetchHeaderReq) || (fetch_state_q == FetchHeaderWait) || cpl_busy) &&
      !cpl_blocked && !hung_q;

  lup_job_engine_wdog #(
    .Width(WordWidth)
  ) u_wdog (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .armed_i   (wdog_armed),
    .activity_i(act_q),
    .limit_i   (wdog_limit),
    .expire_o  (wdog_expire)
  );

  // stop causes, the first one of a cycle wins
  always_comb begin
    stop = 1'b1;
    stop_cause = HaltNone;
    if (wdog_expire) stop_cause = HaltWatchdog;
    else if (fetch_error) stop_cause = HaltDescRead;
    else if (cpl_error) stop_cause = HaltCplWrite;
    else if (abort) stop_cause = HaltAbort;
    else stop = 1'b0;
  end

  assign can_fetch = enable_q && !stopping_q && !stop && (sq_head_q != sq_tail) &&
      (slot_state_q[alloc_slot_q] == SlotFree) && desc_addr_settled;
  assign allocate = (fetch_state_q == FetchCheck) && check_done && !drop_q && !stop;
  assign allocate_ok = allocate && (check_error == DescOk);
  assign allocate_header = allocate_ok && check_ctx.soft_input;
  assign allocate_run = allocate_ok && !check_ctx.soft_input;
  assign check_load = desc_beat && !desc_rsp_err_i && !drop_q && !stop;
  assign check_start = check_load && desc_last;
  assign check_cancel = (fetch_state_q == FetchCheck) && (drop_q || stop);

  // descriptor address of the head

  lup_job_engine_ring_addr #(
    .EntryBytes(DescriptorBytes)
  ) u_desc_addr (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .base_i   (sq_base),
    .index_i  (sq_head_q),
    .addr_o   (desc_addr),
    .settled_o(desc_addr_settled)
  );

  // descriptor fetch
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_state_q <= FetchIdle;
      drop_q <= 1'b0;
      desc_addr_q <= '0;
      header_slot_q <= '0;
    end else begin
      if (allocate_header) begin
        header_slot_q <= alloc_slot_q;
      end

      unique case (fetch_state_q)
        FetchIdle: begin
          if (can_fetch) begin
            fetch_state_q <= FetchReq;
            desc_addr_q   <= desc_addr;
          end
        end
        FetchReq: begin
          if (desc_req_ready_i) begin
            fetch_state_q <= FetchWait;
          end
        end
        FetchWait: begin
          if (desc_last) begin
            fetch_state_q <= check_start ? FetchCheck : FetchIdle;
          end
        end
        FetchCheck: begin
          if (allocate_header) begin
            fetch_state_q <= FetchHeaderReq;
            desc_addr_q   <= check_ctx.prior_base;
          end else if (check_cancel || allocate) begin
            fetch_state_q <= FetchIdle;
          end
        end
        FetchHeaderReq: begin
          if (desc_req_ready_i) begin
            fetch_state_q <= FetchHeaderWait;
          end
        end
        FetchHeaderWait: begin
          if (header_read_error) begin
            fetch_state_q <= FetchIdle;
          end else if (header_start) begin
            fetch_state_q <= FetchHeaderCheck;
          end
        end
        FetchHeaderCheck: begin
          if (prior_done) begin
            fetch_state_q <= FetchIdle;
          end
        end
        default: fetch_state_q <= FetchIdle;
      endcase

      if (fetch_state_q == FetchIdle) begin
        drop_q <= 1'b0;
      end else if (stop) begin
        drop_q <= 1'b1;
      end
    end
  end

  // slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_state_q <= {Slots{SlotFree}};
      slot_timer_q <= '0;
      kill_q <= '0;
      slot_status_q <= {Slots{StatusOk}};
      slot_detail_q <= {Slots{DescOk}};
      slot_index_q <= '0;
      slot_cookie_q <= '0;
      job_start_q <= '0;
      alloc_slot_q <= '0;
      sq_head_q <= '0;
      job_ctx_q <= '0;
    end else begin
      job_start_q <= '0;

      for (int s = 0; s < Slots; s++) begin
        unique case (slot_state_q[s])
          SlotFree: ;
          // A kill before the header has passed sets the status at once, and
          // the slot is done when the header read ends. A read error on the
          // header ranks first, and a failing header counts only if nothing
          // killed the job before.
          SlotHeader: begin
            if (header_slot_q == slot_t'(s)) begin
              if (slot_status_q[s] == StatusOk) begin
                if (header_read_error) begin
                  slot_status_q[s] <= StatusReadError;
                end else if (wdog_expire) begin
                  slot_status_q[s] <= StatusTimeout;
                end else if (abort) begin
                  slot_status_q[s] <= StatusAborted;
                end else if (header_end && prior_error) begin
                  slot_status_q[s] <= StatusDescError;
                  slot_detail_q[s] <= DescPriorHdr;
                end
              end
              if (header_end) begin
                if (header_pass && slot_status_q[s] == StatusOk && !wdog_expire && !abort) begin
                  slot_state_q[s] <= SlotRun;
                  slot_timer_q[s] <= SettleCycles;
                  job_ctx_q[s] <= check_ctx;
                  job_ctx_q[s].loading <= prior_loading;
                  job_ctx_q[s].valid <= 1'b1;
                  job_ctx_q[s].desc_index <= slot_index_q[s];
                  job_start_q.valid <= 1'b1;
                  job_start_q.slot <= slot_t'(s);
                end else begin
                  slot_state_q[s] <= SlotDone;
                end
              end
            end
          end
          SlotRun: begin
            if (slot_timer_q[s] != '0) begin
              slot_timer_q[s] <= slot_timer_q[s] - 1'b1;
            end else if (free_cond[s]) begin
              slot_state_q[s] <= SlotFlush;
              slot_timer_q[s] <= FlushCycles;
            end
            if (!kill_q[s]) begin
              if (rd_err_q[s]) begin
                kill_q[s] <= 1'b1;
                slot_status_q[s] <= StatusReadError;
              end else if (wdog_expire) begin
                kill_q[s] <= 1'b1;
                slot_status_q[s] <= StatusTimeout;
              end else if (abort) begin
                kill_q[s] <= 1'b1;
                slot_status_q[s] <= StatusAborted;
              end
            end
          end
          SlotFlush: begin
            if (slot_timer_q[s] != '0) begin
              slot_timer_q[s] <= slot_timer_q[s] - 1'b1;
            end else begin
              slot_state_q[s] <= SlotDone;
              if (!kill_q[s] && wr_err_q[s]) begin
                slot_status_q[s] <= StatusWriteError;
              end
            end
          end
          SlotDone: begin
            if (cpl_response && cpl_slot == slot_t'(s)) begin
              slot_state_q[s] <= SlotFree;
              kill_q[s] <= 1'b0;
              job_ctx_q[s].valid <= 1'b0;
            end
          end
          default:  slot_state_q[s] <= SlotFree;
        endcase
      end

      if (allocate) begin
        slot_index_q[alloc_slot_q] <= sq_head_q;
        slot_cookie_q[alloc_slot_q] <= check_ctx.cookie;
        slot_detail_q[alloc_slot_q] <= check_error;
        alloc_slot_q <= alloc_slot_q + 1'b1;
        sq_head_q <= sq_head_q + 1'b1;
        if (allocate_header) begin
          slot_state_q[alloc_slot_q]  <= SlotHeader;
          slot_status_q[alloc_slot_q] <= StatusOk;
        end else if (allocate_run) begin
          slot_state_q[alloc_slot_q] <= SlotRun;
          slot_timer_q[alloc_slot_q] <= SettleCycles;
          slot_status_q[alloc_slot_q] <= StatusOk;
          job_ctx_q[alloc_slot_q] <= check_ctx;
          job_ctx_q[alloc_slot_q].valid <= 1'b1;
          job_ctx_q[alloc_slot_q].desc_index <= sq_head_q;
          job_start_q.valid <= 1'b1;
          job_start_q.slot <= alloc_slot_q;
        end else begin
          slot_state_q[alloc_slot_q]  <= SlotDone;
          slot_status_q[alloc_slot_q] <= StatusDescError;
        end
      end else if (sq_head_write) begin
        sq_head_q <= index_wdata;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      stats_clear[s] = allocate_ok && (alloc_slot_q == slot_t'(s));
    end
  end

  // completion writer
  logic [Slots-1:0] slot_done;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      slot_done[s] = (slot_state_q[s] == SlotDone);
    end
  end

  lup_job_engine_cpl u_cpl (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .cq_base_i         (cq_base),
    .cq_head_i         (cq_head),
    .cq_tail_write_i   (cq_tail_write),
    .index_wdata_i     (index_wdata),
    .slot_done_i       (slot_done),
    .slot_status_i     (slot_status_q),
    .slot_detail_i     (slot_detail_q),
    .slot_index_i      (slot_index_q),
    .slot_cookie_i     (slot_cookie_q),
    .saturations_i     (saturations),
    .floors_i          (floors),
    .gated_i           (gated),
    .slot_o            (cpl_slot),
    .busy_o            (cpl_busy),
    .blocked_o         (cpl_blocked),
    .response_o        (cpl_response),
    .ok_o              (cpl_ok),
    .error_o           (cpl_error),
    .cq_full_o         (cq_full),
    .cq_tail_o         (cq_tail),
    .last_status_o     (last_status),
    .last_saturations_o(last_saturations),
    .last_floors_o     (last_floors),
    .last_gated_o      (last_gated),
    .last_sequence_o   (last_sequence),
    .last_cookie_o     (last_cookie),
    .cpl_req_valid_o   (cpl_req_valid_o),
    .cpl_req_ready_i   (cpl_req_ready_i),
    .cpl_req_o         (cpl_req_o),
    .cpl_rsp_valid_i   (cpl_rsp_valid_i),
    .cpl_rsp_err_i     (cpl_rsp_err_i)
  );

  // engine control
  logic stopping;
  logic halted;
  logic hung;
  logic halt_done;
  logic halt_now;

  // A stop that finds the engine idle halts in the same update. Otherwise the
  // engine reads as halted from the first idle cycle, one cycle before
  // stopping_q and halted_q follow.
  assign halt_done = stopping_q && !busy;
  assign halt_now = stop && !busy;
  assign stopping = stopping_q && busy;
  assign hung = hung_q && busy;
  assign halted = halted_q || halt_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      stopping_q <= 1'b0;
      halted_q <= 1'b0;
      hung_q <= 1'b0;
      halt_cause_q <= HaltNone;
      irq_status_q <= '0;
      irq_q <= 1'b0;
    end else begin
      if (halt_done) begin
        stopping_q <= 1'b0;
        halted_q <= 1'b1;
        hung_q <= 1'b0;
      end

      if (ctrl_write && !abort) begin
        if (!ctrl_enable) begin
          enable_q <= 1'b0;
        end else if (!stopping && !hung) begin
          enable_q <= 1'b1;
          halted_q <= 1'b0;
        end
      end

      if (stop) begin
        enable_q   <= 1'b0;
        stopping_q <= busy;
        halted_q   <= !busy;
        if (!stopping) begin
          halt_cause_q <= stop_cause;
        end
      end

      if (wdog_expire && busy) begin
        hung_q <= 1'b1;
      end

      irq_status_q <= (irq_status_q & ~irq_clear) |
          (IrqWidth'(cpl_ok) << IrqDone) |
          (IrqWidth'(halt_done && halt_cause_q != HaltAbort) << IrqHalt) |
          (IrqWidth'(halt_now && stop_cause != HaltAbort) << IrqHalt) |
          (IrqWidth'(wdog_expire) << IrqWdog);
      irq_q <= |(irq_status_q & irq_enable);
    end
  end

  // register views
  assign ctrl_word = WordWidth'(enable_q);

  always_comb begin
    status_word = '0;
    status_word[StatusEnabledBit] = enable_q;
    status_word[StatusBusyBit] = busy;
    status_word[StatusStoppingBit] = stopping;
    status_word[StatusHaltedBit] = halted;
    status_word[StatusHungBit] = hung;
    status_word[StatusCqFullBit] = cq_full;
    status_word[StatusSlotsLsb+:SlotCountWidth] = slots_in_use;
  end

  // outputs
  assign irq_o = irq_q;
  assign desc_req_valid_o = (fetch_state_q == FetchReq) || (fetch_state_q == FetchHeaderReq);
  assign desc_req_header_o = (fetch_state_q == FetchHeaderReq);
  assign desc_req_addr_o = desc_addr_q;
  assign job_ctx_o = job_ctx_q;
  assign job_start_o = job_start_q;
  assign kill_o = kill_q;

  // Entries are composed only while the ring has room, but a CQ_HEAD write can fill it before the
  // AW. The write DMA takes the full test here and holds an entry that has not started its AW.
  assign cpl_hold_o = cq_full;

  // assertions
  // verilog_format: off
  desc_req_held_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_req_valid_o && !desc_req_ready_i |=> desc_req_valid_o && $stable(desc_req_addr_o));

  desc_addr_of_head_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_req_valid_o && !desc_req_header_o |->
        desc_req_addr_o == sq_base + (addr_t'(sq_head_q) << DescAlign));

  desc_rsp_expected_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_rsp_valid_i |-> fetch_state_q inside {FetchWait, FetchHeaderWait});

  desc_in_page_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_req_valid_o && !desc_req_header_o |-> desc_req_addr_o[DescAlign-1:0] == '0 &&
        desc_req_addr_o[$clog2(PageBytes)-1:0] <= ($clog2(PageBytes))'(PageBytes - DescriptorBytes));

  header_addr_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_req_header_o |-> desc_req_addr_o == check_ctx.prior_base && desc_req_addr_o[6:0] == '0);

  if (Cfg.has_soft_input) begin : g_header_assert
    header_of_soft_job_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_state_q inside {FetchHeaderReq, FetchHeaderWait, FetchHeaderCheck} |->
          check_ctx.soft_input && !check_busy && slot_state_q[header_slot_q] == SlotHeader);
  end else begin : g_no_header_assert
    no_header_read_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !desc_req_header_o && !check_ctx.soft_input);
  end

  prior_idle_outside_header_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    fetch_state_q != FetchHeaderCheck |-> !prior_busy && !prior_done);

  start_pulse_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_start_o.valid |-> job_ctx_o[job_start_o.slot].valid &&
        slot_state_q[job_start_o.slot] == SlotRun ##1 !job_start_o.valid);

  check_runs_in_fetch_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    fetch_state_q == FetchCheck |-> check_busy || check_done);

  check_idle_outside_fetch_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    fetch_state_q != FetchCheck |-> !check_done);

  in_order_when_empty_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    all_free |-> alloc_slot_q == cpl_slot);

  enable_excludes_stop_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    enable_q |-> !stopping_q && !hung_q && !halted_q);

  hung_while_stopping_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    hung_q |-> stopping_q);

  stopping_while_busy_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    stopping_q |-> $past(busy));

  idle_stop_halts_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    stop && !busy |=> halted_q && !stopping_q);

  irq_level_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ##1 irq_o == $past(|(irq_status_q & irq_enable)));

  for (genvar s = 0; s < Slots; s++) begin : g_assert
    kill_only_occupied_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      kill_o[s] |-> slot_state_q[s] != SlotFree);

    kill_held_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      kill_o[s] && slot_state_q[s] != SlotFree |=> kill_o[s] || $past(cpl_response));

    context_stable_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_state_q[s] != SlotFree && !$past(slot_state_q[s] inside {SlotFree, SlotHeader}) |->
          $stable(job_ctx_o[s]));

    header_slot_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_state_q[s] == SlotHeader |-> header_slot_q == slot_t'(s) && !job_ctx_o[s].valid &&
          fetch_state_q inside {FetchHeaderReq, FetchHeaderWait, FetchHeaderCheck});

    context_valid_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_ctx_o[s].valid |-> slot_state_q[s] inside {SlotRun, SlotFlush, SlotDone});

    // A completion entry may be composed in the first cycle of SlotDone, so
    // the flush must outlast the units' last increments through the pipeline.
    stats_final_in_done_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_state_q[s] == SlotDone |=>
          $stable(saturations[s]) && $stable(floors[s]) && $stable(gated[s]))
    else $error("statistics of slot %0d changed after its job had finished", s);
  end

  for (genvar k = 0; k < NumStats; k++) begin : g_stat_assert
    stat_of_live_slot_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      stats_i[k].valid |-> slot_state_q[stats_i[k].slot] inside {SlotRun, SlotFlush})
    else $error("statistics increment %0d for a slot that is not running", k);
  end
  // verilog_format: on

endmodule
