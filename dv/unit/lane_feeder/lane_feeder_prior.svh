  // Prior bytes leave with the lane beats as they leave the FFT, 89 cycles after the lane
  // feeder's output in the FR2 build, and with the lane feeder's output in the others.
  localparam int PriorDelay = Cfg.has_fft ? 89 : 0;
  localparam int PriorStep = Users > 8 ? 2 : 1;

  bit          prior_frame;
  int          prior_frame_id;
  frame_tag_t  prior_frame_tag;
  int          prior_frame_beat;
  prior_beat_t prior_exp_q      [$];
  bit          prior_known_q    [$];
  int          prior_frames;
  int          prior_soft_frames;
  int          prior_full_frames;
  int          prior_partial_lanes;

  // byte k of the sequence of lane l: user u's Q[u] priors of the lane, users in order, each
  // from byte l * Q[u] of the user's prior word, the word after the segment's Y words
  function automatic logic [7:0] prior_byte(int id, int l, int k);
    int j;
    int offset;
    j = segs[id].job;
    offset = 0;
    for (int u = 0; u < jobs[j].users; u++) begin
      int q;
      q = int'(jobs[j].qm[u]);
      if (k < offset + q) begin
        logic [RdDataWidth-1:0] word;
        word = word_data(id, 2 * group_lanes(j, segs[id].group) + u);
        return word[8*(l*q+k-offset)+:8];
      end
      offset += q;
    end
    return 8'h00;
  endfunction

  function automatic int prior_length(int j);
    int length;
    length = 0;
    for (int u = 0; u < jobs[j].users; u++) length += int'(jobs[j].qm[u]);
    return length;
  endfunction

  function automatic prior_beat_t prior_expected(int id, frame_tag_t tag, int b);
    prior_beat_t e;
    int j;
    e = '0;
    j = segs[id].job;
    e.valid = 1'b1;
    e.sof = b == 0;
    e.eof = b == FrameBeats - 1;
    e.slot = slot_t'(jobs[j].slot);
    e.soft_input = jobs[j].soft_input;
    if (jobs[j].soft_input) begin
      for (int l = 0; l < Lanes; l++) begin
        if (!tag.lane_mask[l]) continue;
        for (int p = 0; p < PriorStep; p++) begin
          e.bytes[l][p] = prior_byte(id, l, PriorStep * b + p);
        end
      end
    end
    return e;
  endfunction

  // one expectation a cycle, compared PriorDelay cycles later; H frames and tokens give none
  function automatic void check_prior();
    prior_beat_t e;
    bit known;
    e = '0;
    known = 1'b1;
    if (prior_frame && prior_frame_tag.kind == FrameY) begin
      if (prior_frame_id < 0) known = 1'b0;
      else e = prior_expected(prior_frame_id, prior_frame_tag, prior_frame_beat);
      if (known && prior_frame_beat == 0) begin
        int j;
        j = segs[prior_frame_id].job;
        prior_frames++;
        if (jobs[j].soft_input) begin
          prior_soft_frames++;
          if (prior_length(j) == PriorStep * FrameBeats) prior_full_frames++;
          if (prior_frame_tag.lane_mask != '1) prior_partial_lanes++;
        end
      end
    end
    prior_exp_q.push_back(e);
    prior_known_q.push_back(known);
    if (prior_exp_q.size() > PriorDelay) begin
      e = prior_exp_q.pop_front();
      known = prior_known_q.pop_front();
      if (known && prior !== e) begin
        $error("prior beat: got valid %0d sof %0d eof %0d slot %0d soft %0d bytes %h, expected valid %0d sof %0d eof %0d slot %0d soft %0d bytes %h",
               prior.valid, prior.sof, prior.eof, prior.slot, prior.soft_input, prior.bytes,
               e.valid, e.sof, e.eof, e.slot, e.soft_input, e.bytes);
        errors++;
      end
    end
  endfunction

  function automatic void make_soft(int j, int q);
    jobs[j].soft_input = 1'b1;
    for (int u = 0; u < 16; u++) begin
      jobs[j].qm[u] = (q > 0) ? 4'(q) : 4'(2 * $urandom_range(4, 1));
    end
  endfunction

  // soft-input jobs: one user, every user at 256-QAM, a partial last group at stride 15, soft
  // and plain jobs back to back, a kill and a read error, interference vectors and sets, then
  // random jobs of which half have soft input
  function automatic void soft_jobs(int count);
    add_job(jobs.size() % Slots, 2, 12, 3, 1, 1'b0, -1, -1, 0);
    make_soft(jobs.size() - 1, 0);
    add_job(jobs.size() % Slots, 3, 4, 4, Users, 1'b1, -1, -1, 0);
    make_soft(jobs.size() - 1, 8);
    add_job(jobs.size() % Slots, 2, 16, 3, Users / 2, 1'b0, -1, -1, 0);
    add_job(jobs.size() % Slots, 2, 8, 5, Users, 1'b0, -1, -1, 'b100);
    make_soft(jobs.size() - 1, 0);
    add_job(jobs.size() % Slots, 3, 16, 6, 3, 1'b0, 5, -1, 0);
    make_soft(jobs.size() - 1, 0);
    add_job(jobs.size() % Slots, 3, 16, 6, Users - 2, 1'b1, -1, 4, 'b10, 2);
    make_soft(jobs.size() - 1, 0);
    add_job(jobs.size() % Slots, 2, 12, 4, Users / 2, 1'b1, -1, -1, 'b1010, Users / 2);
    make_soft(jobs.size() - 1, 0);
    for (int i = 0; i < count; i++) begin
      int users;
      int nsym;
      users = $urandom_range(Users, 1);
      nsym = $urandom_range(13, 1);
      add_job(jobs.size() % Slots, $urandom_range(4, 1), 4 * $urandom_range(4, 1), nsym, users,
              1'($urandom_range(1)), -1, -1, random_set_starts(), $urandom_range(Users - users));
      if ($urandom_range(1) == 0) make_soft(jobs.size() - 1, 0);
    end
  endfunction

  function automatic void check_prior_end();
    $display("prior beats: %0d Y frames, %0d with soft input, %0d with every byte used, %0d partial",
             prior_frames, prior_soft_frames, prior_full_frames, prior_partial_lanes);
    if (prior_soft_frames == 0 || prior_full_frames == 0 || prior_partial_lanes == 0) begin
      $error("soft-input frames, frames of full prior sequences and partial groups must all occur");
      errors++;
    end
    if (prior_soft_frames == prior_frames) begin
      $error("no plain Y frame beside the soft-input ones");
      errors++;
    end
  endfunction
