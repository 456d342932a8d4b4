module lup_ipu_props
  import lup_pkg::*;
#(
  parameter int unsigned HalfBits = 2 + SlotWidth + GroupWidth + SetWidth
) (
  input logic                                         clk_i,
  input logic                                         rst_ni,
  input logic       [Slots-1:0]                       kill_i,
  input bpu_out_t   [ Bpus-1:0]                       bpu_i,
  input logic       [ Bpus-1:0]                       w_free_o,
  /* verilator lint_off UNUSEDSIGNAL */
  input lane_beat_t                                   in_q,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic       [ Bpus-1:0][1:0]                  match,
  input logic       [ Bpus-1:0][1:0][   HalfBits-1:0] half_q,
  input logic       [ Bpus-1:0]                       fill_half_q,
  input logic       [ Bpus-1:0][1:0]                  ram_req,
  input logic       [ Bpus-1:0][1:0]                  ram_we,
  input logic       [ Bpus-1:0][1:0][AntIdxWidth-1:0] ram_addr,
  input logic                                         frame_pending_q,
  input logic       [ Bpus-1:0]                       frame_used_q,
  input logic       [ Bpus-1:0]                       frame_half_q
);

  localparam int unsigned Halves = 2;
  localparam int unsigned TagBits = SlotWidth + GroupWidth + SetWidth;
  localparam int unsigned BasepointStep = 5;
  localparam logic [1:0] Free = 2'd0;
  localparam logic [1:0] Filling = 2'd1;
  localparam logic [1:0] Ready = 2'd2;
  localparam logic [1:0] InUse = 2'd3;
  localparam int unsigned RowCountWidth = AntIdxWidth + 1;

  logic [Bpus-1:0][Halves-1:0][1:0] state;
  logic [Bpus-1:0][Halves-1:0][1:0] state_q;
  logic [Bpus-1:0][Halves-1:0][TagBits-1:0] tag;
  logic [Bpus-1:0][Halves-1:0][TagBits-1:0] tag_q;
  logic [Bpus-1:0][Halves-1:0] held;
  logic [Bpus-1:0][Halves-1:0] read;
  logic [Bpus-1:0][Halves-1:0] frame_owns;
  logic [TagBits-1:0] frame_tag;
  logic y_frame;
  logic [Bpus-1:0] serves;
  logic settled_q;

  // events of the previous cycle that may end a half
  logic [Bpus-1:0][Halves-1:0] eoj_hit_q;
  logic [Bpus-1:0][Halves-1:0] release_q;
  logic [Bpus-1:0][Halves-1:0] segment_end_q;
  logic [Bpus-1:0][Halves-1:0] killed_q;
  logic [Bpus-1:0] row_q;
  logic [Bpus-1:0] terms_q;

  // halves that the last sample of a Y frame read, for its soft output
  logic frame_end_q;
  logic [Bpus-1:0][Halves-1:0] owned_end_q;

  // rows of the build so far
  logic [Bpus-1:0] building_q;
  logic [Bpus-1:0][RowCountWidth-1:0] rows_q;

  for (genvar k = 0; k < Bpus; k++) begin : g_unit_fields
    for (genvar h = 0; h < Halves; h++) begin : g_half_fields
      assign state[k][h] = half_q[k][h][HalfBits-1-:2];
      assign tag[k][h]   = half_q[k][h][TagBits-1:0];
      assign held[k][h]  = state[k][h] == Ready || state[k][h] == InUse;
      assign read[k][h]  = ram_req[k][h] && !ram_we[k][h];
    end
  end

  // units of the frame's basepoints, at stride 15 the pair {0, 3} or {1, 2}
  assign y_frame   = in_q.valid && in_q.tag.kind == FrameY;
  assign frame_tag = {in_q.tag.slot, in_q.tag.group, in_q.tag.set};

  always_comb begin
    for (int k = 0; k < Bpus; k++) begin
      if (in_q.tag.stride15 && in_q.tag.pair) begin
        serves[k] = (k == 1 && in_q.tag.lane_mask[0]) || (k == 2 && in_q.tag.lane_mask[Lanes-1]);
      end else if (in_q.tag.stride15) begin
        serves[k] = (k == 0 && in_q.tag.lane_mask[0]) || (k == 3 && in_q.tag.lane_mask[Lanes-1]);
      end else begin
        serves[k] = in_q.tag.lane_mask[BasepointStep*k];
      end
      for (int h = 0; h < Halves; h++) begin
        frame_owns[k][h] = y_frame && serves[k] && held[k][h] && tag[k][h] == frame_tag;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= '0;
      tag_q         <= '0;
      eoj_hit_q     <= '0;
      release_q     <= '0;
      segment_end_q <= '0;
      killed_q      <= '0;
      row_q         <= '0;
      terms_q       <= '0;
      frame_end_q   <= 1'b0;
      owned_end_q   <= '0;
    end else begin
      state_q <= state;
      tag_q   <= tag;
      for (int k = 0; k < Bpus; k++) begin
        row_q[k]   <= bpu_i[k].row_valid;
        terms_q[k] <= bpu_i[k].terms_valid;
        for (int h = 0; h < Halves; h++) begin
          eoj_hit_q[k][h] <= in_q.eoj && in_q.eoj_slot == tag[k][h][TagBits-1-:SlotWidth];
          release_q[k][h] <= match[k][h] && in_q.eof && in_q.tag.last;
          segment_end_q[k][h] <= frame_owns[k][h] && in_q.eof && in_q.tag.last;
          killed_q[k][h] <= kill_i[tag[k][h][TagBits-1-:SlotWidth]];
        end
      end
      frame_end_q <= y_frame && in_q.eof;
      owned_end_q <= '0;
      if (y_frame && in_q.eof) begin
        owned_end_q <= frame_owns;
      end
    end
  end

  lup_reset_props u_reset (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .settled_o(settled_q)
  );

  lup_bpu_build_props #(
    .RowCountWidth(RowCountWidth)
  ) u_build (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .bpu_i     (bpu_i),
    .w_free_i  (w_free_o),
    .building_o(building_q),
    .rows_o    (rows_q)
  );

`ifdef FORMAL
  // the segment proofs check the reads, every other run the ownership and the covers
`ifdef PROVE_SEGMENT
  always_comb begin
    if (rst_ni) begin
      for (int k = 0; k < Bpus; k++) begin
        for (int h = 0; h < Halves; h++) begin
          // a Y frame reads exactly the halves of its own units that carry its slot, group and set
          if (read[k][h]) begin
            assert (frame_owns[k][h]);
          end
          if (frame_owns[k][h]) begin
            assert (read[k][h]);
          end

          // A held half is freed exactly at the last Y frame of its group-segment or at its
          // slot's end-of-job token, so every build is released once.
          if (settled_q && (state_q[k][h] == Ready || state_q[k][h] == InUse)) begin
            assert (state[k][h] != Filling);
            assert ((state[k][h] == Free) == (segment_end_q[k][h] || eoj_hit_q[k][h]));
          end
          if (settled_q && state_q[k][h] == Filling && terms_q[k]) begin
            assert (state[k][h] == (killed_q[k][h] ? Free : Ready));
          end
          if (settled_q && state_q[k][h] == Filling && !terms_q[k]) begin
            assert (state[k][h] == Filling);
          end
          if (settled_q && state_q[k][h] == Free) begin
            assert (state[k][h] == Free || state[k][h] == Filling);
          end
        end

        // the soft output of a frame takes the halves read by its last sample, whose terms are
        // not written again before that output
        if (settled_q && frame_end_q) begin
          assert (frame_used_q[k] == (owned_end_q[k] != '0));
          assert (!frame_used_q[k] || frame_half_q[k] == owned_end_q[k][1]);
        end
        if (frame_pending_q && frame_used_q[k] && bpu_i[k].terms_valid) begin
          assert (fill_half_q[k] != frame_half_q[k]);
        end
      end
    end
  end
`else
  always_comb begin
    if (rst_ni) begin
      for (int k = 0; k < Bpus; k++) begin
        // at most one half of a unit fills, and the fill pointer names it
        assert (!(state[k][0] == Filling && state[k][1] == Filling));
        assert (!(state[k][0] == Filling || state[k][1] == Filling) ||
                state[k][fill_half_q[k]] == Filling);
        assert (building_q[k] == (state[k][0] == Filling || state[k][1] == Filling));

        // every row of a build is written into one half of the unit
        if (bpu_i[k].row_valid) begin
          assert (ram_we[k][0] != ram_we[k][1]);
        end
        for (int h = 0; h < Halves; h++) begin
          // a write is a row of the build at its own row index
          if (ram_we[k][h]) begin
            assert (bpu_i[k].row_valid && ram_addr[k][h] == rows_q[k][AntIdxWidth-1:0]);
          end

          // exclusive ownership: written only while FILLING or by the row that claims it,
          // read only while READY or IN USE
          if (ram_req[k][h] && ram_we[k][h]) begin
            assert (building_q[k] ? state[k][h] == Filling : state[k][h] == Free);
          end
          if (ram_req[k][h] && !ram_we[k][h]) begin
            assert (state[k][h] == Ready || state[k][h] == InUse);
          end

          if (settled_q) begin
            // FREE -> FILLING at the first row of a build
            if (state_q[k][h] == Free) begin
              assert (state[k][h] == Free || (state[k][h] == Filling && row_q[k]));
            end
            // FILLING -> READY at the terms, or FREE for a killed slot
            if (state_q[k][h] == Filling) begin
              assert (state[k][h] == Filling ||
                      (state[k][h] == Ready && terms_q[k] && !killed_q[k][h]) ||
                      (state[k][h] == Free && terms_q[k] && killed_q[k][h]));
            end
            // READY -> IN USE at a Y frame; READY or IN USE -> FREE at the release or end of job
            if (state_q[k][h] == Ready) begin
              assert (state[k][h] == Ready || state[k][h] == InUse ||
                      (state[k][h] == Free && (release_q[k][h] || eoj_hit_q[k][h])));
            end
            if (state_q[k][h] == InUse) begin
              assert (state[k][h] == InUse ||
                      (state[k][h] == Free && (release_q[k][h] || eoj_hit_q[k][h])));
            end
            // the tag of an owned half never changes
            if (state_q[k][h] != Free) begin
              assert (tag[k][h] == tag_q[k][h]);
            end
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (state[0][0] == Filling && state[3][0] == Filling && rows_q[0] == 4);
      cover (ram_we[1][0] && rows_q[1] == 2 && !bpu_i[2].row_valid);
    end
  end
`endif
`else
  // the same properties as concurrent assertions, for the simulator
  for (genvar k = 0; k < Bpus; k++) begin : g_unit_check
    // verilog_format: off
    one_filling_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(state[k][0] == Filling && state[k][1] == Filling));

    fill_pointer_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      state[k][0] == Filling || state[k][1] == Filling |-> state[k][fill_half_q[k]] == Filling);

    building_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      building_q[k] == (state[k][0] == Filling || state[k][1] == Filling));

    row_written_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      bpu_i[k].row_valid |-> ram_we[k][0] != ram_we[k][1]);
    // verilog_format: on

    for (genvar h = 0; h < Halves; h++) begin : g_half_check
      // verilog_format: off
      row_address_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
        ram_we[k][h] |-> bpu_i[k].row_valid && ram_addr[k][h] == rows_q[k][AntIdxWidth-1:0]);

      write_owned_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
        ram_req[k][h] && ram_we[k][h] |->
        (building_q[k] ? state[k][h] == Filling : state[k][h] == Free));

      read_ready_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
        ram_req[k][h] && !ram_we[k][h] |-> state[k][h] == Ready || state[k][h] == InUse);

      from_free_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
        settled_q && state_q[k][h] == Free |->
        state[k][h] == Free || (state[k][h] == Filling && row_q[k]));

      from_filling_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
        settled_q && state_q[k][h] == Filling |->
        state[k][h] == Filling ||
        (state[k][h] == Ready && terms_q[k] && !killed_q[k][h]) ||
        (state[k][h] == Free && terms_q[k] && killed_q[k][h]));

      from_ready_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
        settled_q && state_q[k][h] == Ready |->
        state[k][h] == Ready || state[k][h] == InUse ||
        (state[k][h] == Free && (release_q[k][h] || eoj_hit_q[k][h])));

      from_in_use_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
        settled_q && state_q[k][h] == InUse |->
        state[k][h] == InUse || (state[k][h] == Free && (release_q[k][h] || eoj_hit_q[k][h])));

      tag_held_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
        settled_q && state_q[k][h] != Free |-> tag[k][h] == tag_q[k][h]);
      // verilog_format: on
    end
  end

  for (genvar k = 0; k < Bpus; k++) begin : g_unit_segment
    for (genvar h = 0; h < Halves; h++) begin : g_half_segment
      // verilog_format: off
      read_own_tag_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
        read[k][h] |-> frame_owns[k][h]);

      own_tag_read_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
        frame_owns[k][h] |-> read[k][h]);

      released_once_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
        settled_q && (state_q[k][h] == Ready || state_q[k][h] == InUse) |->
        state[k][h] != Filling &&
        (state[k][h] == Free) == (segment_end_q[k][h] || eoj_hit_q[k][h]));

      closed_by_terms_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
        settled_q && state_q[k][h] == Filling && terms_q[k] |->
        state[k][h] == (killed_q[k][h] ? Free : Ready));

      filling_held_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
        settled_q && state_q[k][h] == Filling && !terms_q[k] |-> state[k][h] == Filling);

      claimed_from_free_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
        settled_q && state_q[k][h] == Free |-> state[k][h] == Free || state[k][h] == Filling);
      // verilog_format: on
    end

    // verilog_format: off
    soft_halves_read_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      settled_q && frame_end_q |->
      frame_used_q[k] == (owned_end_q[k] != '0) &&
      (!frame_used_q[k] || frame_half_q[k] == owned_end_q[k][1]));

    soft_terms_kept_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      frame_pending_q && frame_used_q[k] && bpu_i[k].terms_valid |->
      fill_half_q[k] != frame_half_q[k]);
    // verilog_format: on
  end
`endif

endmodule
