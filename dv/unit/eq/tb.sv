module tb;
  import lup_pkg::*;

  localparam int NumJobs = 40;
  localparam int TimeoutCycles = 200000;
  // cycles from the input's eof to done, and from an input token to the output token
  localparam int EqLatency = 6;
  localparam int MaxExp = 4;
  // the 8-user benches run the FR2 and FR1 builds side by side, the 16-user bench its own build
  localparam bit Layers16 = Users > 8;
  localparam int Builds = Layers16 ? 1 : 2;
  // the 16-user bench keeps its build at the first index
  localparam int BuildIdxFr2 = 0;
  localparam int BuildIdxFr1 = 1;

  typedef enum int {
    DataSmall,
    DataFull,
    DataMixed,
    DataSparse,
    DataKinds
  } data_kind_e;

  typedef struct {
    int slot;
    int users;
    int columns;
    int thr_data;
    int thr_matrix;
    int frames;
  } job_t;

  typedef struct {
    bit          eoj;
    int          slot;
    longint      due;
    frame_tag_t  tag;
    lane_terms_t terms;
    shortint     xr[Builds][Lanes][Users];
    shortint     xi[Builds][Lanes][Users];
    int          sat[Builds];
    int          gated[Builds];
    int          job;
  } entry_t;

  `include "unit_bench.svh"

  // design ports
  job_ctx_array_t job_ctx;
  ipu_out_t in;
  eq_out_t out[Builds];
  stat_inc_t stat[Builds];

  if (Layers16) begin : g_l16
    lup_eq #(
      .Cfg(CfgL16)
    ) u_l16 (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .job_ctx_i(job_ctx),
      .in_i     (in),
      .out_o    (out[0]),
      .stat_o   (stat[0])
    );
  end else begin : g_fr
    lup_eq #(
      .Cfg(CfgFr2)
    ) u_fr2 (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .job_ctx_i(job_ctx),
      .in_i     (in),
      .out_o    (out[BuildIdxFr2]),
      .stat_o   (stat[BuildIdxFr2])
    );

    lup_eq #(
      .Cfg(CfgFr1)
    ) u_fr1 (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .job_ctx_i(job_ctx),
      .in_i     (in),
      .out_o    (out[BuildIdxFr1]),
      .stat_o   (stat[BuildIdxFr1])
    );
  end

  lup_model_pkg::lup_ref_model model[Builds];
  entry_t expected[$];
  entry_t stat_due[$];
  int token_seen[int];
  int frames_sent;
  int frames_checked;
  int tokens_checked;
  int stats_checked;
  int saturating_frames;
  int gated_frames;
  int partial_frames;
  int back_to_back;
  int stale_skipped;
  int interference_frames;
  bit holds_product[Lanes][Users];
  int exp_seen[MaxExp+1];
  longint last_eof;

  function automatic shortint random_sample(data_kind_e kind);
    case (kind)
      DataSmall: return shortint'(int'($urandom_range(4095, 0)) - 2048);
      DataFull: return shortint'($urandom());
      DataMixed: return shortint'(shortint'($urandom()) >>> pick(9));
      default:
      return (pick(
          3
      ) == 0) ? shortint'(int'($urandom_range(
          63, 0
      )) - 32) : shortint'(shortint'($urandom()) >>> pick(
          12
      ));
    endcase
  endfunction

  function automatic shortint full_scale();
    return pick(2) == 0 ? 16'sh7fff : 16'sh8000;
  endfunction

  function automatic int random_threshold();
    case (pick(
        5
    ))
      0: return 0;
      1: return pick(256);
      2: return pick(4096);
      3: return 16'hffff;
      default: return pick(65536);
    endcase
  endfunction

  // exponent of an operand, counted for the stimulus check
  function automatic void count_exp(shortint re, shortint im);
    longint mant_re;
    longint mant_im;
    int exponent;
    lup_model_pkg::to_vp(longint'(re), longint'(im), mant_re, mant_im, exponent);
    exp_seen[exponent]++;
  endfunction

  task automatic start_job(job_t job);
    job_ctx_t ctx;
    ctx = job_ctx_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
    ctx.valid = 1'b1;
    ctx.users = UserCntWidth'(job.users);
    ctx.columns = UserCntWidth'(job.columns);
    ctx.thr_data = ThrWidth'(job.thr_data);
    ctx.thr_matrix = ThrWidth'(job.thr_matrix);
    job_ctx[job.slot] <= ctx;
  endtask

  // A gated MAC of the FR2 build keeps the operands of its last ungated beat, and so does a MAC
  // of the 16-layer build on a zero W entry and a MAC of a column at or above the user count.
  // Such beats over a nonzero held product are counted, because only they show that the stale
  // term is dropped.
  function automatic void count_stale_skipped(
      job_t job, shortint yr[Lanes][Antennas], shortint yi[Lanes][Antennas],
      shortint wr[Lanes][Antennas][Users], shortint wi[Lanes][Antennas][Users]);
    for (int l = 0; l < Lanes; l++) begin
      for (int b = 0; b < Antennas; b++) begin
        longint mag_y;
        mag_y =
            lup_model_pkg::max_value(lup_model_pkg::abs1(yr[l][b]), lup_model_pkg::abs1(yi[l][b]));
        for (int u = 0; u < Users; u++) begin
          longint mag_w;
          bit gated;
          bit zero_skip;
          mag_w = lup_model_pkg::max_value(lup_model_pkg::abs1(wr[l][b][u]),
                                           lup_model_pkg::abs1(wi[l][b][u]));
          gated = !Layers16 && mag_y < job.thr_data && mag_w < job.thr_matrix;
          zero_skip = (Layers16 && wr[l][b][u] == 0 && wi[l][b][u] == 0) || u >= job.users;
          if (gated || zero_skip) begin
            if (holds_product[l][u]) stale_skipped++;
          end else begin
            holds_product[l][u] = (yr[l][b] != 0 || yi[l][b] != 0) &&
                (wr[l][b][u] != 0 || wi[l][b][u] != 0);
          end
        end
      end
    end
  endfunction

  // one Y frame of 64 beats with its reference results
  task automatic send_frame(job_t job, int job_idx, int symbol);
    data_kind_e kind = data_kind_e'(pick(DataKinds));
    shortint yr[Lanes][lup_dv_pkg::Antennas];
    shortint yi[Lanes][lup_dv_pkg::Antennas];
    shortint wr[Lanes][lup_dv_pkg::Antennas][lup_dv_pkg::MaxUsers];
    shortint wi[Lanes][lup_dv_pkg::Antennas][lup_dv_pkg::MaxUsers];
    shortint mwr[Lanes][lup_dv_pkg::Antennas][lup_dv_pkg::MaxUsers];
    shortint mwi[Lanes][lup_dv_pkg::Antennas][lup_dv_pkg::MaxUsers];
    entry_t e;
    frame_tag_t tag;
    bit zero_padded;

    tag = frame_tag_t'({$urandom(), $urandom()});
    tag.kind = FrameY;
    tag.slot = slot_t'(job.slot);
    tag.index = SymWidth'(symbol);
    tag.lane_mask = lane_mask_t'((32'h1 << (4 * (1 + pick(4)))) - 1);
    if (tag.lane_mask != '1) partial_frames++;
    zero_padded = Layers16 && pick(2) == 0;

    // invalid lanes carry zeros
    for (int l = 0; l < Lanes; l++) begin
      for (int b = 0; b < Antennas; b++) begin
        yr[l][b] = tag.lane_mask[l] ? random_sample(kind) : 16'sd0;
        yi[l][b] = tag.lane_mask[l] ? random_sample(kind) : 16'sd0;
        for (int u = 0; u < Users; u++) begin
          wr[l][b][u] = tag.lane_mask[l] ? random_sample(kind) : 16'sd0;
          wi[l][b][u] = tag.lane_mask[l] ? random_sample(kind) : 16'sd0;
          // padded users carry zero W from the basepoint units, and a few entries are zero
          if (Layers16 && ((zero_padded && u >= job.users) || pick(16) == 0)) begin
            wr[l][b][u] = 16'sd0;
            wi[l][b][u] = 16'sd0;
          end
          // interference columns carry full-scale W, and the columns past them zero
          if (job.columns > job.users && u >= job.users) begin
            wr[l][b][u] = (u < job.columns && tag.lane_mask[l]) ? full_scale() : 16'sd0;
            wi[l][b][u] = (u < job.columns && tag.lane_mask[l]) ? full_scale() : 16'sd0;
          end
          if (tag.lane_mask[l]) count_exp(wr[l][b][u], wi[l][b][u]);
        end
        if (tag.lane_mask[l]) count_exp(yr[l][b], yi[l][b]);
      end
    end

    e.eoj  = 1'b0;
    e.slot = job.slot;
    e.tag  = tag;
    e.job  = job_idx;
    for (int l = 0; l < Lanes; l++) begin
      for (int u = 0; u < Users; u++) begin
        e.terms[l][u] = term_t'({$urandom(), $urandom()});
      end
    end
    // The columns at or above the user count are masked like those of padded users, so the
    // model sees them as the zero W entries of padded users.
    for (int l = 0; l < Lanes; l++) begin
      for (int b = 0; b < Antennas; b++) begin
        for (int u = 0; u < Users; u++) begin
          mwr[l][b][u] = (u < job.users) ? wr[l][b][u] : 16'sd0;
          mwi[l][b][u] = (u < job.users) ? wi[l][b][u] : 16'sd0;
        end
      end
    end
    for (int m = 0; m < Builds; m++) begin
      e.sat[m]   = 0;
      e.gated[m] = 0;
      for (int l = 0; l < Lanes; l++) begin
        shortint xr[lup_dv_pkg::MaxUsers];
        shortint xi[lup_dv_pkg::MaxUsers];
        int sat;
        int gated;
        model[m].eq_lane(job.users, job.thr_data, job.thr_matrix, yr[l], yi[l], mwr[l], mwi[l], xr,
                         xi, sat, gated);
        for (int u = 0; u < Users; u++) begin
          e.xr[m][l][u] = xr[u];
          e.xi[m][l][u] = xi[u];
        end
        if (tag.lane_mask[l]) begin
          e.sat[m] += sat;
          e.gated[m] += gated;
        end
      end
    end
    if (e.sat[BuildIdxFr2] != 0) saturating_frames++;
    if (job.columns > job.users) interference_frames++;
    if (e.gated[BuildIdxFr2] != 0) gated_frames++;
    count_stale_skipped(job, yr, yi, wr, wi);

    // the idle beat after the frame reuses the data assignments, because Verilator commits the
    // nonblocking assignments of one time step in statement order, and a separate clear would
    // drop the first beat of a frame that follows at once
    for (int b = 0; b <= Antennas; b++) begin
      bit beat;
      int index;
      beat  = b < Antennas;
      index = beat ? b : 0;
      in.valid <= beat;
      in.sof   <= beat && b == 0;
      in.eof   <= b == Antennas - 1;
      in.tag   <= tag;
      for (int l = 0; l < Lanes; l++) begin
        in.y[l].re <= beat ? yr[l][index] : 16'sd0;
        in.y[l].im <= beat ? yi[l][index] : 16'sd0;
        for (int u = 0; u < Users; u++) begin
          in.w[l][u].re <= beat ? wr[l][index][u] : 16'sd0;
          in.w[l][u].im <= beat ? wi[l][index][u] : 16'sd0;
        end
      end
      // the terms come with eof and hold until the next eof
      if (b == Antennas - 1) in.terms <= e.terms;
      if (b == 0 && cycle + 1 == last_eof + 1) back_to_back++;
      if (b == Antennas - 1) begin
        last_eof = cycle + 1;
        e.due = last_eof + EqLatency;
        expected.push_back(e);
      end
      if (beat) @(posedge clk);
    end
    frames_sent++;
  endtask

  task automatic send_token(int slot, int job_idx);
    entry_t e;
    e.eoj  = 1'b1;
    e.slot = slot;
    e.job  = job_idx;
    e.due  = cycle + 1 + EqLatency;
    expected.push_back(e);
    in.eoj <= 1'b1;
    in.eoj_slot <= slot_t'(slot);
    @(posedge clk);
    in.eoj <= 1'b0;
  endtask

  // stimulus: jobs alternate between the slots, and a slot is reused once its token is out
  initial begin
    job_t jobs[NumJobs];
    start_bench();
    // the 16-layer build has no gating, as the FR1 build
    for (int m = 0; m < Builds; m++) model[m] = new(Layers16 || m == BuildIdxFr1);
    in = '0;
    job_ctx = '0;
    last_eof = -100;
    apply_reset();

    foreach (jobs[j]) begin
      jobs[j].slot = j % Slots;
      jobs[j].users = (Layers16 && j % 4 == 0) ? Users : 1 + pick(Users);
      // one job in five carries interference vectors if it has fewer users than the build
      jobs[j].columns = jobs[j].users;
      if (j % 5 == 2 && jobs[j].users < Users) begin
        jobs[j].columns = jobs[j].users + 1 + pick(Users - jobs[j].users);
      end
      jobs[j].thr_data = random_threshold();
      jobs[j].thr_matrix = random_threshold();
      jobs[j].frames = (pick(6) == 0) ? 0 : 1 + pick(5);
    end

    for (int j = 0; j < NumJobs; j++) begin
      if (j >= Slots) begin
        while (!token_seen.exists(j - Slots)) @(posedge clk);
      end
      start_job(jobs[j]);
      @(posedge clk);
      for (int f = 0; f < jobs[j].frames; f++) begin
        if (pick(3) != 0) repeat (pick(20)) @(posedge clk);
        send_frame(jobs[j], j, f);
      end
      if (pick(2) == 0) repeat (pick(10)) @(posedge clk);
      send_token(jobs[j].slot, j);
    end
  end

  // results and tokens, in order and on their cycle, from both builds
  always @(posedge clk) begin
    if (rst_n) begin
      for (int m = 0; m < Builds; m++) begin
        if (out[m].done && out[m].eoj) begin
          $error("build %0d: done and token in one cycle", m);
          errors++;
        end
        if (out[m].done !== out[BuildIdxFr2].done || out[m].eoj !== out[BuildIdxFr2].eoj) begin
          $error("builds disagree on the timing of done or eoj at cycle %0d", cycle);
          errors++;
        end
      end
      if (out[BuildIdxFr2].done || out[BuildIdxFr2].eoj) begin
        if (expected.size() == 0) begin
          $error("unexpected result at cycle %0d", cycle);
          errors++;
        end else begin
          automatic entry_t e = expected.pop_front();
          if (e.eoj != out[BuildIdxFr2].eoj || e.due != cycle) begin
            $error("cycle %0d: got done %0d eoj %0d, expected eoj %0d at cycle %0d", cycle,
                   out[BuildIdxFr2].done, out[BuildIdxFr2].eoj, e.eoj, e.due);
            errors++;
          end else if (e.eoj) begin
            if (int'(out[BuildIdxFr2].eoj_slot) != e.slot) begin
              $error("token of slot %0d, expected %0d", out[BuildIdxFr2].eoj_slot, e.slot);
              errors++;
            end
            token_seen[e.job] = 1;
            tokens_checked++;
          end else begin
            check_frame(e);
            stat_due.push_back(e);
          end
        end
      end
    end
  end

  task automatic check_frame(entry_t e);
    for (int m = 0; m < Builds; m++) begin
      if (out[m].tag !== e.tag || out[m].terms !== e.terms) begin
        $error("build %0d job %0d: tag or terms differ", m, e.job);
        errors++;
      end
      for (int l = 0; l < Lanes; l++) begin
        for (int u = 0; u < Users; u++) begin
          if (out[m].x[l][u].re !== e.xr[m][l][u] || out[m].x[l][u].im !== e.xi[m][l][u]) begin
            if (errors < 20) begin
              $error("build %0d job %0d lane %0d user %0d: x (%0d, %0d), expected (%0d, %0d)", m,
                     e.job, l, u, out[m].x[l][u].re, out[m].x[l][u].im, e.xr[m][l][u],
                     e.xi[m][l][u]);
            end
            errors++;
          end
        end
      end
    end
    frames_checked++;
  endtask

  // statistics one cycle after done
  always @(posedge clk) begin
    if (rst_n) begin
      for (int m = 0; m < Builds; m++) begin
        if (stat[m].valid !== stat[BuildIdxFr2].valid) begin
          $error("builds disagree on the timing of the statistics");
          errors++;
        end
      end
      if (stat[BuildIdxFr2].valid) begin
        if (stat_due.size() == 0) begin
          $error("statistics without a frame at cycle %0d", cycle);
          errors++;
        end else begin
          automatic entry_t e = stat_due.pop_front();
          if (cycle != e.due + 1) begin
            $error("statistics at cycle %0d, expected %0d", cycle, e.due + 1);
            errors++;
          end
          for (int m = 0; m < Builds; m++) begin
            if (int'(stat[m].slot) != e.slot || int'(stat[m].saturations) != e.sat[m] ||
                int'(stat[m].gated) != e.gated[m] || stat[m].floors != '0) begin
              $error(
                  "build %0d job %0d: slot %0d saturations %0d gated %0d floors %0d, expected %0d %0d %0d 0",
                  m, e.job, stat[m].slot, stat[m].saturations, stat[m].gated, stat[m].floors,
                  e.slot, e.sat[m], e.gated[m]);
              errors++;
            end
          end
          stats_checked++;
        end
      end
    end
  end

  // results hold between two done pulses
  eq_out_t out_last[Builds];
  logic checked_hold;

  always @(posedge clk) begin
    if (rst_n && checked_hold && !out[BuildIdxFr2].done) begin
      for (int m = 0; m < Builds; m++) begin
        if (out[m].x !== out_last[m].x || out[m].tag !== out_last[m].tag ||
            out[m].terms !== out_last[m].terms) begin
          $error("build %0d: results changed without done at cycle %0d", m, cycle);
          errors++;
        end
      end
    end
    checked_hold <= rst_n;
    out_last <= out;
  end

  // end of test
  initial begin
    frames_sent = 0;
    frames_checked = 0;
    tokens_checked = 0;
    stats_checked = 0;
    saturating_frames = 0;
    gated_frames = 0;
    partial_frames = 0;
    back_to_back = 0;
    stale_skipped = 0;
    interference_frames = 0;
    foreach (exp_seen[e]) exp_seen[e] = 0;
    wait (rst_n === 1'b1);
    while (cycle < TimeoutCycles && tokens_checked < NumJobs) @(posedge clk);
    repeat (20) @(posedge clk);
    if (tokens_checked != NumJobs || expected.size() != 0 || stat_due.size() != 0 ||
        frames_checked != frames_sent || stats_checked != frames_sent) begin
      $error("timeout: %0d of %0d jobs, %0d of %0d frames, %0d statistics", tokens_checked,
             NumJobs, frames_checked, frames_sent, stats_checked);
      errors++;
    end
    foreach (exp_seen[e]) begin
      if (exp_seen[e] == 0) begin
        $error("no operand with exponent %0d", e);
        errors++;
      end
    end
    if (saturating_frames == 0 || (!Layers16 && gated_frames == 0) || partial_frames == 0 ||
        back_to_back == 0 || stale_skipped == 0 || interference_frames == 0) begin
      $error(
          "stimulus missed a case: %0d saturating, %0d gated, %0d partial, %0d back to back, %0d stale skipped beats, %0d with interference columns",
          saturating_frames, gated_frames, partial_frames, back_to_back, stale_skipped,
          interference_frames);
      errors++;
    end
    $display(
        "jobs %0d, frames %0d (saturating %0d, gated %0d, partial %0d, back to back %0d, interference %0d), %0d skipped beats over a held product",
        tokens_checked, frames_checked, saturating_frames, gated_frames, partial_frames,
        back_to_back, interference_frames, stale_skipped);
    finish_test();
  end

endmodule
