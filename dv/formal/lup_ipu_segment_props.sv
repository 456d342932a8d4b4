module lup_ipu_segment_props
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
  input logic       [ Bpus-1:0][1:0]                  match,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic       [ Bpus-1:0][1:0][   HalfBits-1:0] half_q,
  /* verilator lint_off UNUSEDSIGNAL */
  input logic       [ Bpus-1:0]                       fill_half_q,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic       [ Bpus-1:0][1:0]                  ram_req,
  input logic       [ Bpus-1:0][1:0]                  ram_we,
  /* verilator lint_off UNUSEDSIGNAL */
  input logic       [ Bpus-1:0][1:0][AntIdxWidth-1:0] ram_addr
  /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned Halves = 2;
  localparam int unsigned TagBits = SlotWidth + GroupWidth + SetWidth;
  localparam int unsigned BasepointStep = 5;
  localparam logic [1:0] Free = 2'd0;
  localparam logic [1:0] Filling = 2'd1;
  localparam logic [1:0] Ready = 2'd2;
  localparam logic [1:0] InUse = 2'd3;

  logic [Bpus-1:0][Halves-1:0][1:0] state;
  logic [Bpus-1:0][Halves-1:0][1:0] state_q;
  logic [Bpus-1:0][Halves-1:0][TagBits-1:0] tag;
  logic [Bpus-1:0][Halves-1:0] held;
  logic [Bpus-1:0][Halves-1:0] read;
  logic [Bpus-1:0][Halves-1:0] frame_owns;
  logic [TagBits-1:0] frame_tag;
  logic y_frame;
  logic [Bpus-1:0] serves;

  // events of the previous cycle that may end a half
  logic [Bpus-1:0][Halves-1:0] segment_end_q;
  logic [Bpus-1:0][Halves-1:0] eoj_hit_q;
  logic [Bpus-1:0][Halves-1:0] killed_q;
  logic [Bpus-1:0] terms_q;
  logic settled_q;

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
      segment_end_q <= '0;
      eoj_hit_q     <= '0;
      killed_q      <= '0;
      terms_q       <= '0;
    end else begin
      state_q <= state;
      for (int k = 0; k < Bpus; k++) begin
        terms_q[k] <= bpu_i[k].terms_valid;
        for (int h = 0; h < Halves; h++) begin
          segment_end_q[k][h] <= frame_owns[k][h] && in_q.eof && in_q.tag.last;
          eoj_hit_q[k][h] <= in_q.eoj && in_q.eoj_slot == tag[k][h][TagBits-1-:SlotWidth];
          killed_q[k][h] <= kill_i[tag[k][h][TagBits-1-:SlotWidth]];
        end
      end
    end
  end

  lup_reset_props u_reset (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .settled_o(settled_q)
  );

  lup_bpu_build_props u_build (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .bpu_i     (bpu_i),
    .w_free_i  (w_free_o),
    .building_o(),
    .rows_o    ()
  );

`ifdef FORMAL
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
      end
    end
  end
`else
  // the same properties as concurrent assertions, for the simulator
  for (genvar k = 0; k < Bpus; k++) begin : g_unit_check
    for (genvar h = 0; h < Halves; h++) begin : g_half_check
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
  end
`endif

endmodule
