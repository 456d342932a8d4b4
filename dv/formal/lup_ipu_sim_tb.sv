module tb;
  import lup_pkg::*;

  localparam int unsigned Jobs = 48;
  localparam int unsigned MaxGroups = 3;
  localparam int unsigned MaxSymbols = 3;
  localparam int unsigned MaxSets = 13;
  localparam int unsigned FrameCycles = Antennas;
  localparam int unsigned DrainCycles = 8;
  localparam int unsigned TimeoutCycles = 400000;

  typedef struct {
    slot_t slot;
    int unsigned groups;
    int unsigned symbols;
    int unsigned sets;
    bit stride15;
    bit first_pair;
    lane_mask_t last_mask;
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
  int unsigned seen_pair_reads = 0;
  int unsigned seen_set_ends = 0;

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

  // group-segments alternate between the stride-15 pairs {0, 3} and {1, 2}
  function automatic bit segment_pair(int unsigned j, int unsigned g, int unsigned d);
    return jobs[j].stride15 && (jobs[j].first_pair ^ ((g * jobs[j].sets + d) % 2 == 1));
  endfunction

  function automatic lane_mask_t group_mask(int unsigned j, int unsigned g);
    return g == jobs[j].groups - 1 ? jobs[j].last_mask : '1;
  endfunction

  function automatic bit unit_serves(int unsigned k, int unsigned j, int unsigned g,
                                     int unsigned d);
    lane_mask_t mask = group_mask(j, g);
    if (!jobs[j].stride15) begin
      return mask[5*k];
    end
    if (segment_pair(j, g, d)) begin
      return (k == 1 && mask[0]) || (k == 2 && mask[Lanes-1]);
    end
    return (k == 0 && mask[0]) || (k == 3 && mask[Lanes-1]);
  endfunction

  function automatic bit half_tagged(int unsigned k, int unsigned h, int unsigned j, int unsigned g,
                                     int unsigned d);
    return half_ready[k][h].valid && half_ready[k][h].slot == jobs[j].slot &&
        half_ready[k][h].group == group_t'(g) && half_ready[k][h].set == set_t'(d);
  endfunction

  function automatic bit halves_ready(int unsigned j, int unsigned g, int unsigned d);
    for (int k = 0; k < Bpus; k++) begin
      bit found = half_tagged(k, 0, j, g, d) || half_tagged(k, 1, j, g, d);
      if (unit_serves(k, j, g, d) && !found) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // job schedule, with the stride-15 pair alternating over the group-segments of every job
  initial begin
    bit next_pair = 1'b0;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    for (int j = 0; j < Jobs; j++) begin
      jobs[j].slot = slot_t'(j % Slots);
      jobs[j].groups = $urandom_range(1, MaxGroups);
      jobs[j].sets = chance(15) ? MaxSets : $urandom_range(1, 3);
      jobs[j].symbols = jobs[j].sets == MaxSets ? 1 : $urandom_range(1, MaxSymbols);
      jobs[j].stride15 = chance(40);
      jobs[j].first_pair = next_pair;
      jobs[j].last_mask = lane_mask_t'((32'h1 << (4 * $urandom_range(1, 4))) - 1);
      jobs[j].kill = chance(25);
      jobs[j].kill_ready = jobs[j].kill && chance(50);
      jobs[j].kill_at = $urandom_range(0, 600);
      if (jobs[j].stride15 && jobs[j].groups * jobs[j].sets % 2 == 1) begin
        next_pair = !next_pair;
      end
      builds_left[j] = 0;
      for (int g = 0; g < jobs[j].groups; g++) begin
        for (int d = 0; d < jobs[j].sets; d++) begin
          for (int k = 0; k < Bpus; k++) begin
            builds_left[j] += unit_serves(k, j, g, d);
          end
        end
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
        while (!started[j]) @(negedge clk);
        for (int n = 0; n < jobs[j].groups * jobs[j].sets; n++) begin
          int unsigned g;
          int unsigned d;
          g = n / jobs[j].sets;
          d = n % jobs[j].sets;
          if (!unit_serves(k, j, g, d)) begin
            continue;
          end
          while (!w_free[k] && !kill[jobs[j].slot]) @(negedge clk);
          if (kill[jobs[j].slot]) begin
            builds_left[j]--;
            continue;
          end
          for (int r = 0; r < Antennas; r++) begin
            bpu[k].row_valid = 1'b1;
            bpu[k].slot = jobs[j].slot;
            bpu[k].group = group_t'(g);
            bpu[k].set = set_t'(d);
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

  // lane feeder: the Y frames of each group-segment once its halves are ready, then the end of job
  task automatic send_frame(int unsigned j, int unsigned g, int unsigned d, int unsigned s);
    for (int b = 0; b < FrameCycles; b++) begin
      lane = '0;
      lane.valid = 1'b1;
      lane.sof = b == 0;
      lane.eof = b == FrameCycles - 1;
      lane.tag.kind = FrameY;
      lane.tag.slot = jobs[j].slot;
      lane.tag.group = group_t'(g);
      lane.tag.set = set_t'(d);
      lane.tag.index = SymWidth'(d * jobs[j].symbols + s);
      lane.tag.lane_mask = group_mask(j, g);
      lane.tag.last = s == jobs[j].symbols - 1;
      lane.tag.stride15 = jobs[j].stride15;
      lane.tag.pair = segment_pair(j, g, d);
      @(negedge clk);
    end
    lane = '0;
  endtask

  initial begin
    for (int j = 0; j < Jobs; j++) begin
      while (!started[j]) @(negedge clk);
      for (int n = 0; n < jobs[j].groups * jobs[j].sets && !kill[jobs[j].slot]; n++) begin
        int unsigned g;
        int unsigned d;
        g = n / jobs[j].sets;
        d = n % jobs[j].sets;
        while (!halves_ready(j, g, d) && !kill[jobs[j].slot]) @(negedge clk);
        // some kills land while the halves of a group-segment are READY and unused
        if (jobs[j].kill_ready) begin
          kill[jobs[j].slot] = 1'b1;
        end
        for (int s = 0; s < jobs[j].symbols && !kill[jobs[j].slot]; s++) begin
          send_frame(j, g, d, s);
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
          if (u_dut.u_props.segment_end_q[k][h] &&
              u_dut.u_props.half_q[k][h][SetWidth-1:0] != '0) begin
            seen_set_ends++;
          end
        end
      end
      if (u_dut.u_props.in_q.tag.stride15 &&
          (|u_dut.u_props.read[1] || |u_dut.u_props.read[2])) begin
        seen_pair_reads++;
      end
    end
  end

  initial begin
    while (count_done() != Jobs) @(negedge clk);
    repeat (10) @(negedge clk);
    $display("halves: %0d filled, %0d dropped for a kill, %0d taken in use, %0d released in use,",
             seen_ready, seen_killed_fill, seen_use, seen_use_end);
    $display("        %0d released ready, %0d released by a set's last frame, %0d pair reads",
             seen_ready_end, seen_set_ends, seen_pair_reads);
    if (seen_ready == 0 || seen_killed_fill == 0 || seen_use == 0 || seen_use_end == 0 ||
        seen_ready_end == 0 || seen_set_ends == 0 || seen_pair_reads == 0) begin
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
