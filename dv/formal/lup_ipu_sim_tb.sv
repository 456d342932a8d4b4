module tb;
  import lup_pkg::*;

  localparam int unsigned Jobs = 48;
  localparam int unsigned MaxGroups = 3;
  localparam int unsigned MaxSymbols = 3;
  localparam int unsigned FrameCycles = Antennas;
  localparam int unsigned DrainCycles = 8;
  localparam int unsigned TimeoutCycles = 400000;

  typedef struct {
    slot_t slot;
    int unsigned groups;
    int unsigned symbols;
    bit stride15;
    bit kill;
    bit kill_ready;
    int unsigned kill_at;
  } job_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [Slots-1:0] kill = '0;
  lane_beat_t lane = '0;
  bpu_out_t [Bpus-1:0] bpu = '0;
  logic [Bpus-1:0] w_free;
  bpu_halves_t [Bpus-1:0] half_ready;
  ipu_out_t out;
  logic [Slots-1:0] busy;

  job_t jobs[Jobs];
  bit started[Jobs];
  bit eoj_sent[Jobs];
  bit done[Jobs];
  int unsigned builds_left[Jobs];
  int unsigned seed = 1;
  int unsigned errors = 0;
  int unsigned cycle = 0;

  // transitions seen, to show that the properties were exercised
  int unsigned seen_ready = 0;
  int unsigned seen_killed_fill = 0;
  int unsigned seen_use = 0;
  int unsigned seen_use_end = 0;
  int unsigned seen_ready_end = 0;

  lup_ipu u_dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .kill_i      (kill),
    .lane_i      (lane),
    .bpu_i       (bpu),
    .w_free_o    (w_free),
    .half_ready_o(half_ready),
    .out_o       (out),
    .busy_o      (busy)
  );

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == TimeoutCycles) begin
      $error("time-out: %0d jobs of %0d done", count_done(), Jobs);
      $finish;
    end
  end

  function automatic int unsigned count_done();
    int unsigned n = 0;
    for (int j = 0; j < Jobs; j++) begin
      n += done[j];
    end
    return n;
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic bit unit_serves(int unsigned k, int unsigned j);
    return !jobs[j].stride15 || k == 0 || k == Bpus - 1;
  endfunction

  function automatic bit halves_ready(int unsigned j, int unsigned g);
    for (int k = 0; k < Bpus; k++) begin
      if (unit_serves(
              k, j
          ) && !(half_ready[k][0].valid && half_ready[k][0].slot == jobs[j].slot &&
                 half_ready[k][0].group == group_t'(g)) &&
              !(half_ready[k][1].valid && half_ready[k][1].slot == jobs[j].slot &&
                half_ready[k][1].group == group_t'(g))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // job schedule
  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    for (int j = 0; j < Jobs; j++) begin
      jobs[j].slot = slot_t'(j % Slots);
      jobs[j].groups = $urandom_range(1, MaxGroups);
      jobs[j].symbols = $urandom_range(1, MaxSymbols);
      jobs[j].stride15 = chance(30);
      jobs[j].kill = chance(25);
      jobs[j].kill_ready = jobs[j].kill && chance(50);
      jobs[j].kill_at = $urandom_range(0, 600);
      builds_left[j] = 0;
      for (int k = 0; k < Bpus; k++) begin
        builds_left[j] += unit_serves(k, j) ? jobs[j].groups : 0;
      end
    end
  end

  // slots: a job starts once the job before it in the same slot is done
  initial begin
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int j = 0; j < Jobs; j++) begin
      if (j >= Slots) begin
        while (!done[j-Slots]) @(negedge clk);
      end
      repeat ($urandom_range(0, 20)) @(negedge clk);
      started[j] = 1'b1;
    end
  end

  // kill at a random time after the start, held until the slot is done
  for (genvar j = 0; j < Jobs; j++) begin : g_job
    initial begin
      while (!started[j]) @(negedge clk);
      for (int c = 0; !(eoj_sent[j] && builds_left[j] == 0); c++) begin
        if (jobs[j].kill && c == jobs[j].kill_at) begin
          kill[jobs[j].slot] = 1'b1;
        end
        @(negedge clk);
      end
      repeat (DrainCycles) @(negedge clk);
      kill[jobs[j].slot] = 1'b0;
      done[j] = 1'b1;
    end
  end

  // basepoint units: wait for a free half, 64 rows with gaps, then the terms
  for (genvar k = 0; k < Bpus; k++) begin : g_unit
    initial begin
      for (int j = 0; j < Jobs; j++) begin
        if (!unit_serves(k, j)) begin
          continue;
        end
        while (!started[j]) @(negedge clk);
        for (int g = 0; g < jobs[j].groups; g++) begin
          while (!w_free[k] && !kill[jobs[j].slot]) @(negedge clk);
          if (kill[jobs[j].slot]) begin
            builds_left[j]--;
            continue;
          end
          for (int r = 0; r < Antennas; r++) begin
            bpu[k].row_valid = 1'b1;
            bpu[k].slot = jobs[j].slot;
            bpu[k].group = group_t'(g);
            bpu[k].row = user_vec_t'({
              $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
            });
            @(negedge clk);
            bpu[k].row_valid = 1'b0;
            while (chance(20)) @(negedge clk);
          end
          bpu[k].terms_valid = 1'b1;
          @(negedge clk);
          bpu[k].terms_valid = 1'b0;
          builds_left[j]--;
          repeat ($urandom_range(0, 30)) @(negedge clk);
        end
      end
    end
  end

  // lane feeder: the Y frames of each group once its halves are ready, then the end of job
  task automatic send_frame(int unsigned j, int unsigned g, int unsigned s);
    for (int b = 0; b < FrameCycles; b++) begin
      lane = '0;
      lane.valid = 1'b1;
      lane.sof = b == 0;
      lane.eof = b == FrameCycles - 1;
      lane.tag.kind = FrameY;
      lane.tag.slot = jobs[j].slot;
      lane.tag.group = group_t'(g);
      lane.tag.index = SymWidth'(s);
      lane.tag.lane_mask = '1;
      lane.tag.last = s == jobs[j].symbols - 1;
      lane.tag.stride15 = jobs[j].stride15;
      @(negedge clk);
    end
    lane = '0;
  endtask

  initial begin
    for (int j = 0; j < Jobs; j++) begin
      while (!started[j]) @(negedge clk);
      for (int g = 0; g < jobs[j].groups && !kill[jobs[j].slot]; g++) begin
        while (!halves_ready(j, g) && !kill[jobs[j].slot]) @(negedge clk);
        // some kills land while the halves of a group are READY and unused
        if (jobs[j].kill_ready) begin
          kill[jobs[j].slot] = 1'b1;
        end
        for (int s = 0; s < jobs[j].symbols && !kill[jobs[j].slot]; s++) begin
          send_frame(j, g, s);
          repeat ($urandom_range(0, 3)) @(negedge clk);
        end
      end
      lane.eoj = 1'b1;
      lane.eoj_slot = jobs[j].slot;
      @(negedge clk);
      lane = '0;
      eoj_sent[j] = 1'b1;
    end
  end

  // transitions of the halves, through the property module bound into the design
  always @(posedge clk) begin
    if (rst_n && u_dut.u_props.settled_q) begin
      for (int k = 0; k < Bpus; k++) begin
        for (int h = 0; h < 2; h++) begin
          case ({
            u_dut.u_props.state_q[k][h], u_dut.u_props.state[k][h]
          })
            {2'd1, 2'd2} : seen_ready++;
            {2'd1, 2'd0} : seen_killed_fill++;
            {2'd2, 2'd3} : seen_use++;
            {2'd3, 2'd0} : seen_use_end++;
            {2'd2, 2'd0} : seen_ready_end++;
            default: ;
          endcase
        end
      end
    end
  end

  initial begin
    while (count_done() != Jobs) @(negedge clk);
    repeat (10) @(negedge clk);
    $display("halves: %0d filled, %0d dropped for a kill, %0d taken in use, %0d released in use,",
             seen_ready, seen_killed_fill, seen_use, seen_use_end);
    $display("        %0d released ready", seen_ready_end);
    if (seen_ready == 0 || seen_killed_fill == 0 || seen_use == 0 || seen_use_end == 0 ||
        seen_ready_end == 0) begin
      errors++;
      $error("a transition of the halves was never exercised");
    end
    if (busy != '0) begin
      errors++;
      $error("halves still owned after the last job");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
