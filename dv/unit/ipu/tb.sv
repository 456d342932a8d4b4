module tb;
  import lup_pkg::*;

  localparam int NumJobs = 24;
  localparam int MaxGroups = 4;
  localparam int MaxSymbols = 3;
  localparam int MaxSets = 13;
  localparam int TimeoutCycles = 400000;
  // cycles from a beat at the input to the same beat at the output
  localparam int IpuLatency = 5;
  localparam int UnitLaneStep = 5;
  // the 16-layer build takes H frames on a matrix port of its own, so its lane path has none
  localparam cfg_t Cfg = (Users > 8) ? CfgL16 : CfgFr2;

  typedef enum int {
    JobNormal,
    JobEndEarly,
    JobKilled,
    JobKilledLate,
    JobKinds
  } job_kind_e;

  // one group-segment's basepoint matrices and the interpolated results the output must carry
  class segment_c;
    int slot;
    int group;
    int set;
    bit stride15;
    bit pair;
    lane_mask_t lane_mask;
    int symbols;
    int users;
    int columns;
    logic [Bpus-1:0] unit_mask;
    shortint bwr[Bpus][lup_dv_pkg::Antennas][lup_dv_pkg::MaxUsers];
    shortint bwi[Bpus][lup_dv_pkg::Antennas][lup_dv_pkg::MaxUsers];
    int unsigned binv[Bpus][lup_dv_pkg::MaxUsers];
    int unsigned bsinr[Bpus][lup_dv_pkg::MaxUsers];
    user_vec_t w[Lanes][Antennas];
    lane_terms_t terms;
    bit soft_input;
    soft_terms_t soft_terms[Bpus];
    lane_interp_t [Lanes-1:0] interp;
  endclass

  typedef struct {
    bit          eoj;
    int          slot;
    longint      due;
    logic        sof;
    logic        eof;
    frame_tag_t  tag;
    lane_vec_t   y;
    user_vec_t   w[Lanes];
    lane_terms_t terms;
  } beat_t;

  typedef struct {
    longint                   due;
    frame_tag_t               tag;
    soft_terms_t [Bpus-1:0]   terms;
    lane_interp_t [Lanes-1:0] interp;
    bit                       stride15;
    bit                       partial;
  } soft_beat_t;

  `include "unit_bench.svh"

  logic [Slots-1:0] kill;
  lane_beat_t lane;
  bpu_out_t [Bpus-1:0] bpu;
  logic [Bpus-1:0] w_free;
  bpu_halves_t [Bpus-1:0] half_ready;
  ipu_out_t out;
  ipu_soft_t soft_out;
  logic [Slots-1:0] busy;

  lup_ipu #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .kill_i      (kill),
    .lane_i      (lane),
    .bpu_i       (bpu),
    .w_free_o    (w_free),
    .half_ready_o(half_ready),
    .out_o       (out),
    .soft_o      (soft_out),
    .busy_o      (busy)
  );

  lup_model_pkg::lup_ref_model model;
  segment_c unit_queue[Bpus][$];
  logic [Bpus-1:0] unit_writing;
  beat_t expected[$];
  soft_beat_t soft_expected[$];
  int unsigned soft_state;
  int soft_checked;
  int soft_frames;
  int soft_switches;
  int soft_stride5;
  int soft_pairs[2];
  int soft_partial;
  int soft_after_kill;
  bit soft_last;
  bit [Bpus-1:0][1:0] half_killed;
  bit [Bpus-1:0][1:0] half_after_kill;
  int tokens_checked;
  int beats_checked;
  int frames_sent;
  int h_frames;
  int stride15_groups;
  int interpolated_groups;
  int partial_groups;
  int killed_jobs;
  int killed_late_jobs;
  int early_jobs;
  int thirteen_set_groups[2];
  int pair_segments;
  int partial_pair_groups;
  int set_releases;
  int shared_group_halves;
  bit next_pair;
  int fewer_users;
  int interference_groups;

  // half of the interference entries at full scale, of either sign
  function automatic shortint interference_sample();
    case (pick(
        4
    ))
      0: return 16'sh7fff;
      1: return 16'sh8000;
      default: return shortint'($urandom());
    endcase
  endfunction

  // units with a basepoint among the valid lanes, one every stride lanes from lane 0
  function automatic logic [Bpus-1:0] basepoint_units(int stride, int valid_lanes);
    logic [Bpus-1:0] unit_mask = '0;
    for (int l = 0; l < valid_lanes; l += stride) unit_mask[l/UnitLaneStep] = 1'b1;
    return unit_mask;
  endfunction

  // stride-15 pairs: pair 0 is units {0, 3}, pair 1 is units {1, 2}
  function automatic int pair_unit(bit pair, bit second);
    if (second) return pair ? 2 : 3;
    return pair ? 1 : 0;
  endfunction

  // The reference model takes a stride-15 group's basepoints from units 0 and 3, so the
  // matrices of pair 1 are handed to it in those places.
  function automatic int model_unit(segment_c g, int k);
    if (!g.stride15) return k;
    if (k == 0) return pair_unit(g.pair, 1'b0);
    if (k == Bpus - 1) return pair_unit(g.pair, 1'b1);
    return -1;
  endfunction

  // The soft terms come from a generator of their own, so that the draws of the other stimulus
  // stay those of the bench without them.
  function automatic int unsigned soft_draw();
    soft_state ^= soft_state << 13;
    soft_state ^= soft_state >> 17;
    soft_state ^= soft_state << 5;
    return soft_state;
  endfunction

  function automatic soft_terms_t soft_random();
    logic [32*(($bits(soft_terms_t)+31)/32)-1:0] bits;
    for (int i = 0; i < $bits(bits); i += 32) bits[i+:32] = soft_draw();
    return soft_terms_t'(bits[$bits(soft_terms_t)-1:0]);
  endfunction

  // the diagonal of T is not kept
  function automatic soft_terms_t soft_view(soft_terms_t terms);
    soft_terms_t view = terms;
    for (int u = 0; u < Users; u++) view.t[u][u] = '0;
    return view;
  endfunction

  // Each valid lane takes its left basepoint's unit, and the next basepoint's unit with the
  // weight round(1024 n / S) when that basepoint is a valid lane. A basepoint lane and a lane
  // past the last basepoint take the left unit alone.
  function automatic lane_interp_t [Lanes-1:0] expected_interp(bit stride15, bit pair,
                                                               int valid_lanes);
    lane_interp_t [Lanes-1:0] interp = '0;
    int stride = stride15 ? 15 : 5;
    for (int l = 0; l < valid_lanes; l++) begin
      int lane_a = stride * (l / stride);
      int lane_b = lane_a + stride;
      int unit_a = stride15 ? pair_unit(pair, lane_a != 0) : lane_a / UnitLaneStep;
      int unit_b = stride15 ? pair_unit(pair, 1'b1) : lane_b / UnitLaneStep;
      interp[l].left  = BpuIdxWidth'(unit_a);
      interp[l].right = BpuIdxWidth'(unit_a);
      if (l != lane_a && lane_b < valid_lanes) begin
        interp[l].right  = BpuIdxWidth'(unit_b);
        interp[l].weight = InterpWeightWidth'(model.interp_weight(l - lane_a, stride));
      end
    end
    return interp;
  endfunction

  function automatic segment_c make_segment(int slot, int group, int set, bit stride15, bit pair,
                                            int valid_lanes, int symbols, int users, int columns,
                                            bit soft_input);
    segment_c g = new();
    int stride;
    shortint mwr[Bpus][lup_dv_pkg::Antennas][lup_dv_pkg::MaxUsers];
    shortint mwi[Bpus][lup_dv_pkg::Antennas][lup_dv_pkg::MaxUsers];
    int unsigned minv[Bpus][lup_dv_pkg::MaxUsers];
    int unsigned msinr[Bpus][lup_dv_pkg::MaxUsers];
    g.slot = slot;
    g.group = group;
    g.set = set;
    g.stride15 = stride15;
    g.pair = stride15 && pair;
    g.lane_mask = lane_mask_t'((32'h1 << valid_lanes) - 1);
    g.symbols = symbols;
    g.users = users;
    g.columns = columns;
    g.soft_input = soft_input;
    stride = g.stride15 ? 15 : 5;
    if (g.stride15) begin
      g.unit_mask = '0;
      g.unit_mask[pair_unit(g.pair, 1'b0)] = 1'b1;
      g.unit_mask[pair_unit(g.pair, 1'b1)] = valid_lanes == Lanes;
    end else begin
      g.unit_mask = basepoint_units(stride, valid_lanes);
    end
    for (int k = 0; k < Bpus; k++) begin
      for (int u = 0; u < Users; u++) begin
        bit active = g.unit_mask[k] && u < g.users;
        bit interference = g.unit_mask[k] && u >= g.users && u < g.columns;
        g.binv[k][u]  = active ? int'($urandom_range(65535, 0)) : 0;
        g.bsinr[k][u] = active ? int'($urandom_range((1 << SinrWidth) - 1, 0)) : 0;
        if (interference) begin
          g.binv[k][u] = pick(2) == 0 ? (1 << TermWidth) - 1 : int'($urandom_range(65535, 0));
          g.bsinr[k][u] = pick(2) == 0 ? (1 << SinrWidth) - 1 :
              int'($urandom_range((1 << SinrWidth) - 1, 0));
        end
        for (int b = 0; b < Antennas; b++) begin
          g.bwr[k][b][u] = active ? shortint'($urandom()) : 16'sd0;
          g.bwi[k][b][u] = active ? shortint'($urandom()) : 16'sd0;
          if (interference) begin
            g.bwr[k][b][u] = interference_sample();
            g.bwi[k][b][u] = interference_sample();
          end
        end
      end
    end

    for (int k = 0; k < Bpus; k++) begin
      int unit = model_unit(g, k);
      for (int u = 0; u < Users; u++) begin
        minv[k][u]  = unit < 0 ? 0 : g.binv[unit][u];
        msinr[k][u] = unit < 0 ? 0 : g.bsinr[unit][u];
        for (int b = 0; b < Antennas; b++) begin
          mwr[k][b][u] = unit < 0 ? 16'sd0 : g.bwr[unit][b][u];
          mwi[k][b][u] = unit < 0 ? 16'sd0 : g.bwi[unit][b][u];
        end
      end
    end

    // reference results, zero in invalid lanes
    for (int l = 0; l < Lanes; l++) begin
      shortint wr[lup_dv_pkg::Antennas][lup_dv_pkg::MaxUsers];
      shortint wi[lup_dv_pkg::Antennas][lup_dv_pkg::MaxUsers];
      int unsigned inv_bias[lup_dv_pkg::MaxUsers];
      int unsigned sinr[lup_dv_pkg::MaxUsers];
      if (l < valid_lanes) begin
        model.interp(stride, valid_lanes, l, mwr, mwi, minv, msinr, wr, wi, inv_bias, sinr);
      end
      for (int u = 0; u < Users; u++) begin
        g.terms[l][u].inv_bias = (l < valid_lanes) ? TermWidth'(inv_bias[u]) : '0;
        g.terms[l][u].sinr = (l < valid_lanes) ? SinrWidth'(sinr[u]) : '0;
        for (int b = 0; b < Antennas; b++) begin
          g.w[l][b][u].re = (l < valid_lanes) ? wr[b][u] : 16'sd0;
          g.w[l][b][u].im = (l < valid_lanes) ? wi[b][u] : 16'sd0;
        end
      end
    end

    // soft terms with a nonzero diagonal, which the halves drop; zeros for a plain job
    for (int k = 0; k < Bpus; k++) begin
      g.soft_terms[k] = (soft_input && g.unit_mask[k]) ? soft_random() : '0;
    end
    g.interp = expected_interp(g.stride15, g.pair, valid_lanes);
    return g;
  endfunction

  // basepoint unit k: 64 rows with occasional gaps, then the terms, whenever a half is free
  for (genvar k = 0; k < Bpus; k++) begin : g_writer
    initial begin
      segment_c g;
      bpu[k] = '0;
      unit_writing[k] = 1'b0;
      wait (rst_n === 1'b1);
      forever begin
        while (unit_queue[k].size() == 0) @(posedge clk);
        unit_writing[k] = 1'b1;
        g = unit_queue[k].pop_front();
        while (!w_free[k] && !kill[g.slot]) @(posedge clk);
        // a killed job's matrices that find no free half are never built
        if (!w_free[k]) begin
          unit_writing[k] = 1'b0;
          continue;
        end
        for (int b = 0; b < Antennas; b++) begin
          if (b != 0 && pick(8) == 0) begin
            bpu[k].row_valid <= 1'b0;
            repeat (1 + pick(3)) @(posedge clk);
          end
          bpu[k].row_valid <= 1'b1;
          bpu[k].slot <= slot_t'(g.slot);
          bpu[k].group <= group_t'(g.group);
          bpu[k].set <= set_t'(g.set);
          for (int u = 0; u < Users; u++) begin
            bpu[k].row[u].re <= g.bwr[k][b][u];
            bpu[k].row[u].im <= g.bwi[k][b][u];
          end
          @(posedge clk);
        end
        bpu[k].row_valid   <= 1'b0;
        bpu[k].terms_valid <= 1'b1;
        bpu[k].soft_terms  <= g.soft_terms[k];
        for (int u = 0; u < Users; u++) begin
          bpu[k].terms[u].inv_bias <= TermWidth'(g.binv[k][u]);
          bpu[k].terms[u].sinr <= SinrWidth'(g.bsinr[k][u]);
        end
        @(posedge clk);
        bpu[k].terms_valid <= 1'b0;
        unit_writing[k] = 1'b0;
      end
    end
  end

  function automatic bit writes_done();
    for (int k = 0; k < Bpus; k++) begin
      if (unit_queue[k].size() != 0 || unit_writing[k]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit group_ready(segment_c g);
    for (int k = 0; k < Bpus; k++) begin
      bit found = 1'b0;
      for (int h = 0; h < 2; h++) begin
        if (half_ready[k][h].valid && int'(half_ready[k][h].slot) == g.slot &&
            int'(half_ready[k][h].group) == g.group && int'(half_ready[k][h].set) == g.set) begin
          found = 1'b1;
        end
      end
      if (g.unit_mask[k] && !found) return 1'b0;
    end
    return 1'b1;
  endfunction

  // a Y frame of the group-segment, or an H frame that must not reach the output and may
  // carry the set and pair of another group-segment
  task automatic send_frame(segment_c g, frame_kind_e kind, int symbol, bit last);
    frame_tag_t tag;
    tag = frame_tag_t'({$urandom(), $urandom()});
    tag.kind = kind;
    tag.slot = slot_t'(g.slot);
    tag.group = group_t'(g.group);
    if (kind == FrameY) begin
      tag.set  = set_t'(g.set);
      tag.pair = g.pair;
    end
    tag.index = SymWidth'(symbol);
    tag.lane_mask = g.lane_mask;
    tag.last = last;
    tag.stride15 = g.stride15;
    tag.soft_input = g.soft_input;
    // the idle beat after the frame reuses the data assignments, and the task has one call
    // site, because Verilator commits the nonblocking assignments of one time step in statement
    // order, and a separate clear would drop the first beat of a frame that follows at once
    for (int b = 0; b <= Antennas; b++) begin
      beat_t e;
      lane_vec_t data;
      bit beat;
      beat = b < Antennas;
      data = '0;
      if (beat) begin
        for (int l = 0; l < Lanes; l++) data[l] = g.lane_mask[l] ? cplx16_t'($urandom()) : '0;
      end
      lane.valid <= beat;
      lane.sof   <= beat && b == 0;
      lane.eof   <= b == Antennas - 1;
      lane.tag   <= tag;
      lane.data  <= data;
      if (beat && kind == FrameY) begin
        e.eoj = 1'b0;
        e.due = cycle + 1 + IpuLatency;
        e.sof = (b == 0);
        e.eof = (b == Antennas - 1);
        e.tag = tag;
        e.y   = data;
        for (int l = 0; l < Lanes; l++) e.w[l] = g.w[l][b];
        e.terms = g.terms;
        expected.push_back(e);
      end
      if (beat && kind == FrameY && b == Antennas - 1) begin
        soft_beat_t f;
        f.due = cycle + 1 + IpuLatency;
        f.tag = tag;
        for (int k = 0; k < Bpus; k++) begin
          f.terms[k] = g.unit_mask[k] ? soft_view(g.soft_terms[k]) : '0;
        end
        f.interp   = g.interp;
        f.stride15 = g.stride15;
        f.partial  = g.lane_mask != '1;
        soft_expected.push_back(f);
      end
      if (beat) @(posedge clk);
    end
    if (kind == FrameY) frames_sent++;
    else h_frames++;
  endtask

  task automatic send_token(int slot);
    beat_t e;
    e.eoj  = 1'b1;
    e.slot = slot;
    e.due  = cycle + 1 + IpuLatency;
    expected.push_back(e);
    lane.eoj <= 1'b1;
    lane.eoj_slot <= slot_t'(slot);
    @(posedge clk);
    lane.eoj <= 1'b0;
  endtask

  // Jobs 0 to 2 are fixed: 13 sets at stride 5, 13 sets at stride 15, and a stride-15 job whose
  // partial last group falls to the pair {1, 2}. The others are drawn.
  task automatic run_job(int job_idx);
    int slot = job_idx % Slots;
    int groups = 1 + pick(MaxGroups);
    job_kind_e kind = job_kind_e'(pick(JobKinds));
    bit stride15 = pick(3) == 0;
    int sets;
    int last_lanes = 4 * (1 + pick(4));
    int users = Users;
    int columns;
    int symbols;
    int cut;
    int draw = pick(5);
    segment_c list[$];
    sets = 1;
    if (draw == 0) sets = MaxSets;
    else if (draw < 3) sets = 2 + pick(2);
    if (job_idx < 3) begin
      kind = JobNormal;
      stride15 = job_idx != 0;
      sets = job_idx == 2 ? 1 : MaxSets;
    end
    if (job_idx == 2) begin
      last_lanes = 4 * (1 + pick(3));
      groups = next_pair ? 1 + 2 * pick(2) : 2 + 2 * pick(2);
    end
    symbols = sets == MaxSets ? 1 : 1 + pick(MaxSymbols);

    // padded users of the 16-layer build's smaller jobs carry zero matrices and terms
    if (Cfg.matrix_port && pick(2) == 0) begin
      users = 1 + pick(Users - 1);
      fewer_users++;
    end

    // The interference columns of an IRC job carry nonzero matrices and terms, which the
    // interpolator carries like a user's and the equalizer drops.
    columns = users;
    if (pick(3) == 0) begin
      users   = 1 + pick(Users - 1);
      columns = users + 1 + pick(Users - users);
      interference_groups++;
    end

    // group-segments in group order and set order within a group, the stride-15 ones
    // alternating between the pairs
    for (int n = 0; n < groups; n++) begin
      int valid_lanes = n == groups - 1 ? last_lanes : Lanes;
      for (int d = 0; d < sets; d++) begin
        segment_c g = make_segment(
            slot, n, d, stride15, next_pair, valid_lanes, symbols, users, columns, job_idx % 2 == 1
        );
        if (stride15) next_pair = !next_pair;
        list.push_back(g);
        for (int k = 0; k < Bpus; k++) begin
          if (g.unit_mask[k]) unit_queue[k].push_back(g);
        end
      end
    end

    if (kind == JobKilled) begin
      // every matrix of a killed slot is dropped as it turns ready
      killed_jobs++;
      kill[slot] <= 1'b1;
      @(posedge clk);
      while (!writes_done()) @(posedge clk);
      repeat (2) @(posedge clk);
      kill[slot] <= 1'b0;
      if (pick(2) == 0) repeat (pick(10)) @(posedge clk);
      send_token(slot);
      return;
    end

    // A job killed late stops at a drawn frame, so that halves READY or IN USE wait for the
    // token while the matrices built after the kill are dropped.
    cut = list.size() * symbols;
    if (kind == JobKilledLate) cut = pick(list.size() * symbols);
    for (int i = 0; i < list.size(); i++) begin
      segment_c g = list[i];
      int frames = g.symbols;
      bit early = (kind == JobEndEarly && i == list.size() - 1);
      // a job that ends early leaves its last group-segment without the frame marked last
      if (early) begin
        early_jobs++;
        frames = pick(g.symbols);
      end
      if (kind == JobKilledLate) frames = (cut - i * symbols) < frames ? cut - i * symbols : frames;
      if (frames <= 0 && (kind == JobKilledLate || !early)) break;
      while (!group_ready(g)) @(posedge clk);
      // an optional H frame, then the Y frame
      for (int s = 0; s < frames; s++) begin
        for (int step = 0; step < 2; step++) begin
          if (step == 0 && (Cfg.matrix_port || pick(4) != 0)) continue;
          if (step == 1 && pick(2) == 0) repeat (pick(12)) @(posedge clk);
          send_frame(g, step == 0 ? FrameH : FrameY, g.set * symbols + s,
                     step == 1 && !early && s == g.symbols - 1);
        end
      end
      if (frames == g.symbols && !early) begin
        if (g.set != 0) set_releases++;
        if (g.pair) pair_segments++;
        if (g.pair && g.lane_mask != '1) partial_pair_groups++;
        if (sets == MaxSets && g.set == MaxSets - 1) thirteen_set_groups[g.stride15]++;
        if (g.stride15) stride15_groups++;
        if (g.lane_mask != '1) partial_groups++;
        if ($countones(g.unit_mask) > 1) interpolated_groups++;
      end
    end

    if (kind == JobKilledLate) begin
      killed_late_jobs++;
      kill[slot] <= 1'b1;
      @(posedge clk);
    end
    while (!writes_done()) @(posedge clk);
    if (pick(2) == 0) repeat (pick(10)) @(posedge clk);
    send_token(slot);
    if (kind == JobKilledLate) begin
      repeat (IpuLatency) @(posedge clk);
      kill[slot] <= 1'b0;
    end
  endtask

  initial begin
    start_bench();
    model = new(1'b0);
    soft_state = 32'h9e37_79b9 ^ seed;
    kill = '0;
    lane = '0;
    next_pair = 1'b0;
    apply_reset();
    for (int j = 0; j < NumJobs; j++) begin
      run_job(j);
      while (tokens_checked <= j && cycle < TimeoutCycles) @(posedge clk);
      // every half of the finished job is free again
      repeat (2) @(posedge clk);
      if (busy !== '0 || w_free !== '1) begin
        $error("job %0d: busy %b, w_free %b after its token", j, busy, w_free);
        errors++;
      end
    end
  end

  // both halves of a unit held for consecutive group-segments of one group
  always @(posedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < Bpus; k++) begin
        if (half_ready[k][0].valid && half_ready[k][1].valid &&
            half_ready[k][0].slot == half_ready[k][1].slot &&
            half_ready[k][0].group == half_ready[k][1].group &&
            half_ready[k][0].set != half_ready[k][1].set) begin
          shared_group_halves++;
        end
      end
    end
  end

  // output beats and tokens, in order and on their cycle
  always @(posedge clk) begin
    if (rst_n && (out.valid || out.eoj)) begin
      if (expected.size() == 0) begin
        $error("unexpected output at cycle %0d", cycle);
        errors++;
      end else begin
        automatic beat_t e = expected.pop_front();
        if (e.due != cycle || e.eoj != out.eoj || e.eoj == out.valid) begin
          $error("cycle %0d: valid %0d eoj %0d, expected eoj %0d at cycle %0d", cycle, out.valid,
                 out.eoj, e.eoj, e.due);
          errors++;
        end else if (e.eoj) begin
          if (int'(out.eoj_slot) != e.slot) begin
            $error("token of slot %0d, expected %0d", out.eoj_slot, e.slot);
            errors++;
          end
          tokens_checked++;
        end else begin
          if (out.sof !== e.sof || out.eof !== e.eof || out.tag !== e.tag || out.y !== e.y) begin
            $error("cycle %0d: sof, eof, tag or samples differ", cycle);
            errors++;
          end
          for (int l = 0; l < Lanes; l++) begin
            if (out.w[l] !== e.w[l]) begin
              if (errors < 20) begin
                $error("cycle %0d lane %0d: W row %h, expected %h", cycle, l, out.w[l], e.w[l]);
              end
              errors++;
            end
          end
          if (e.eof && out.terms !== e.terms) begin
            for (int l = 0; l < Lanes; l++) begin
              if (out.terms[l] !== e.terms[l] && errors < 20) begin
                $error("cycle %0d lane %0d: terms %h, expected %h", cycle, l, out.terms[l],
                       e.terms[l]);
              end
            end
            errors++;
          end
          beats_checked++;
        end
      end
    end
    // The soft checks share this process, because a process of their own changes the order in
    // which the writers wake at an edge, and with it the stimulus of every seed.
    if (rst_n) begin
      track_kills();
      check_soft();
    end
  end

  // the half that each unit's store fills and the one that its soft output reads
  logic [Bpus-1:0] dut_fill_half;
  logic [Bpus-1:0] dut_soft_half;

  for (genvar k = 0; k < Bpus; k++) begin : g_dut_half
    assign dut_fill_half[k] = u_dut.g_unit[k].u_store.fill_half_q;
    assign dut_soft_half[k] = u_dut.g_unit[k].u_store.soft_half_q;
  end

  // halves whose build followed one dropped for a kill
  task automatic track_kills();
    for (int k = 0; k < Bpus; k++) begin
      if (bpu[k].terms_valid) begin
        half_after_kill[k][dut_fill_half[k]] = half_killed[k][dut_fill_half[k]];
        half_killed[k][dut_fill_half[k]] = kill[bpu[k].slot];
      end
    end
  endtask

  // soft output: one pulse at the eof of every Y frame, with its halves and lane blends
  task automatic check_soft();
    bit due = soft_expected.size() != 0 && soft_expected[0].due == cycle;
    soft_beat_t f;
    if (soft_out.valid !== due) begin
      $error("cycle %0d: soft output valid %b, expected %b", cycle, soft_out.valid, due);
      errors++;
    end
    if (!due) return;
    f = soft_expected.pop_front();
    if (soft_out.tag !== f.tag) begin
      $error("cycle %0d: soft output tag %h, expected %h", cycle, soft_out.tag, f.tag);
      errors++;
    end
    for (int l = 0; l < Lanes; l++) begin
      if (soft_out.interp[l] !== f.interp[l]) begin
        $error(
            "cycle %0d lane %0d: units %0d and %0d with weight %0d, expected %0d and %0d with %0d",
            cycle, l, soft_out.interp[l].left, soft_out.interp[l].right, soft_out.interp[l].weight,
            f.interp[l].left, f.interp[l].right, f.interp[l].weight);
        errors++;
      end
    end
    for (int k = 0; k < Bpus; k++) begin
      if (soft_out.terms[k] !== f.terms[k]) begin
        $error("cycle %0d: soft terms of unit %0d differ", cycle, k);
        errors++;
      end
      if (f.terms[k] != '0 && half_after_kill[k][dut_soft_half[k]]) soft_after_kill++;
    end
    soft_checked++;
    soft_frames += f.tag.soft_input;
    if (soft_checked > 1 && f.tag.soft_input != soft_last) soft_switches++;
    soft_last = f.tag.soft_input;
    if (f.tag.soft_input && !f.stride15) soft_stride5++;
    if (f.tag.soft_input && f.stride15) soft_pairs[f.tag.pair]++;
    if (f.tag.soft_input && f.partial) soft_partial++;
  endtask

  // end of test
  initial begin
    tokens_checked = 0;
    beats_checked = 0;
    frames_sent = 0;
    h_frames = 0;
    stride15_groups = 0;
    interpolated_groups = 0;
    partial_groups = 0;
    killed_jobs = 0;
    killed_late_jobs = 0;
    early_jobs = 0;
    thirteen_set_groups = '{0, 0};
    pair_segments = 0;
    partial_pair_groups = 0;
    set_releases = 0;
    shared_group_halves = 0;
    fewer_users = 0;
    interference_groups = 0;
    soft_checked = 0;
    soft_frames = 0;
    soft_switches = 0;
    soft_stride5 = 0;
    soft_pairs = '{0, 0};
    soft_partial = 0;
    soft_after_kill = 0;
    soft_last = 1'b0;
    half_killed = '0;
    half_after_kill = '0;
    wait (rst_n === 1'b1);
    while (cycle < TimeoutCycles && tokens_checked < NumJobs) @(posedge clk);
    repeat (20) @(posedge clk);
    if (tokens_checked != NumJobs || expected.size() != 0 ||
        beats_checked != frames_sent * Antennas) begin
      $error("timeout: %0d of %0d jobs, %0d beats checked of %0d frames, %0d outstanding",
             tokens_checked, NumJobs, beats_checked, frames_sent, expected.size());
      errors++;
    end
    if (thirteen_set_groups[0] == 0 || thirteen_set_groups[1] == 0 || pair_segments == 0 ||
        partial_pair_groups == 0 || set_releases == 0 || shared_group_halves == 0 ||
        killed_late_jobs == 0) begin
      $error(
          "stimulus missed a case: 13 sets at stride 5 %0d and 15 %0d, pair {1, 2} %0d, of them partial %0d, released by a set's last frame %0d, shared group %0d, killed late %0d",
          thirteen_set_groups[0], thirteen_set_groups[1], pair_segments, partial_pair_groups,
          set_releases, shared_group_halves, killed_late_jobs);
      errors++;
    end
    if (stride15_groups == 0 || interpolated_groups == 0 || partial_groups == 0 ||
        killed_jobs == 0 || early_jobs == 0 || (!Cfg.matrix_port && h_frames == 0) ||
        (Cfg.matrix_port && fewer_users == 0) || interference_groups == 0) begin
      $error(
          "stimulus missed a case: %0d stride 15, %0d interpolated, %0d partial, %0d killed, %0d ended early, %0d H frames, %0d with fewer users, %0d with interference columns",
          stride15_groups, interpolated_groups, partial_groups, killed_jobs, early_jobs, h_frames,
          fewer_users, interference_groups);
      errors++;
    end
    $display(
        "jobs %0d, Y frames %0d, H frames %0d, group-segments: stride 15 %0d, interpolated %0d, partial %0d; killed %0d, ended early %0d",
        tokens_checked, frames_sent, h_frames, stride15_groups, interpolated_groups,
        partial_groups, killed_jobs, early_jobs);
    $display(
        "13 sets: %0d groups at stride 5, %0d at stride 15; pair {1, 2}: %0d group-segments, %0d partial; %0d released by a set's last frame; %0d cycles with both halves of a unit in one group; killed late %0d",
        thirteen_set_groups[0], thirteen_set_groups[1], pair_segments, partial_pair_groups,
        set_releases, shared_group_halves, killed_late_jobs);
    if (Cfg.matrix_port) $display("%0d jobs with fewer than %0d users", fewer_users, Users);
    $display("%0d jobs with interference columns", interference_groups);
    if (soft_checked != frames_sent || soft_expected.size() != 0 || soft_frames == 0 ||
        soft_switches == 0 || soft_stride5 == 0 || soft_pairs[0] == 0 || soft_pairs[1] == 0 ||
        soft_partial == 0 || soft_after_kill == 0) begin
      $error("soft output missed a case or a frame");
      errors++;
    end
    $display(
        "soft output: %0d of %0d Y frames checked, %0d with soft input, %0d changes of the option; soft frames at stride 5 %0d, pair {0, 3} %0d, pair {1, 2} %0d, partial %0d, from a half refilled after a kill %0d",
        soft_checked, frames_sent, soft_frames, soft_switches, soft_stride5, soft_pairs[0],
        soft_pairs[1], soft_partial, soft_after_kill);
    finish_test();
  end

endmodule
