module lup_rd_dma_walk_props
  import lup_pkg::*;
#(
  parameter bit WithH = 1'b0
) (
  input logic                               clk_i,
  input logic                               rst_ni,
  input job_ctx_array_t                     job_ctx_i,
  input job_start_t                         job_start_i,
  input logic           [        Slots-1:0] kill_i,
  input logic                               out_valid_o,
  input seg_kind_e                          out_kind,
  input slot_t                              out_slot,
  input group_t                             out_group,
  input logic           [     SymWidth-1:0] out_index,
  input addr_t                              out_addr,
  input logic           [SegBeatsWidth-1:0] out_beats,
  input logic           [              2:0] walk_state,
  input slot_t                              walk_slot,
  input group_t                             walk_group,
  input logic           [     SymWidth-1:0] walk_sym,
  input logic                               walk_h_index,
  input logic           [        Slots-1:0] walk_started,
  input logic           [        Slots-1:0] walk_h0_done,
  input addr_t          [        Slots-1:0] walk_h_ptr
);

  // walker states of the design
  localparam logic [2:0] StateIdle = 3'd0;
  localparam logic [2:0] StateHead = 3'd1;
  localparam logic [2:0] StateLook = 3'd2;
  localparam logic [2:0] StateNext = 3'd3;
  localparam logic [2:0] StatePrefetch = 3'd4;
  localparam logic [2:0] StateData = 3'd5;
  localparam logic [2:0] StateEnd = 3'd6;

  logic settled_q;
  logic [Slots-1:0] kill_q;

  lup_reset_props u_reset (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .settled_o(settled_q)
  );

  lup_rd_dma_job_props #(
    .HoldCtx(1'b1),
    .WithH  (WithH)
  ) u_job (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .settled_i  (settled_q),
    .job_ctx_i  (job_ctx_i),
    .job_start_i(job_start_i),
    .kill_i     (kill_i),
    .started_i  (walk_started),
    .last_kill_o(kill_q)
  );

  if (!WithH) begin : g_y
    // per slot: no Y segment walked yet, the last one walked, a kill seen and the end marker
    logic [Slots-1:0] first_q;
    logic [Slots-1:0] killed_q;
    logic [Slots-1:0] ended_q;
    group_t [Slots-1:0] last_group_q;
    logic [Slots-1:0][SymWidth-1:0] last_sym_q;
    logic y_walked;
    logic eoj_walked;

    assign y_walked   = out_valid_o && out_kind == SegY;
    assign eoj_walked = out_valid_o && out_kind == SegEoj;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        first_q  <= '0;
        killed_q <= '0;
        ended_q  <= '0;
      end else begin
        for (int s = 0; s < Slots; s++) begin
          if (job_start_i.valid && job_start_i.slot == slot_t'(s)) begin
            first_q[s]  <= 1'b1;
            killed_q[s] <= 1'b0;
            ended_q[s]  <= 1'b0;
          end else begin
            if (kill_i[s]) begin
              killed_q[s] <= 1'b1;
            end
            if (y_walked && out_slot == slot_t'(s)) begin
              first_q[s] <= 1'b0;
            end
            if (eoj_walked && out_slot == slot_t'(s)) begin
              ended_q[s] <= 1'b1;
            end
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (y_walked) begin
        last_group_q[out_slot] <= out_group;
        last_sym_q[out_slot]   <= out_index;
      end
    end

    // the next Y segment after the last one: the next symbol, or symbol 0 of the next group
    function automatic logic follows(logic first, group_t last_group, logic [SymWidth-1:0] last_sym,
                                     job_ctx_t ctx, group_t group, logic [SymWidth-1:0] sym);
      logic in_range;
      in_range = group < ctx.groups && sym < ctx.nsym;
      if (first) begin
        return in_range && group == '0 && sym == '0;
      end else if (last_sym == ctx.nsym - 1'b1) begin
        return in_range && group == last_group + 1'b1 && sym == '0;
      end else begin
        return in_range && group == last_group && sym == last_sym + 1'b1;
      end
    endfunction

    // the end marker of a job that was not killed comes right after its last Y segment
    function automatic logic complete(logic first, group_t last_group,
                                      logic [SymWidth-1:0] last_sym, job_ctx_t ctx);
      return !first && last_group == ctx.groups - 1'b1 && last_sym == ctx.nsym - 1'b1;
    endfunction

    logic y_in_order;
    logic eoj_in_order;
    logic walker_consistent;

    assign y_in_order = !ended_q[out_slot] && follows(
        first_q[out_slot],
        last_group_q[out_slot],
        last_sym_q[out_slot],
        job_ctx_i[out_slot],
        out_group,
        out_index
    );

    assign eoj_in_order = !ended_q[out_slot] && (killed_q[out_slot] || complete(
        first_q[out_slot], last_group_q[out_slot], last_sym_q[out_slot], job_ctx_i[out_slot]
    ));

    // idle, data and end are the only states of the walker without H
    always_comb begin
      walker_consistent = walk_state inside {StateIdle, StateData, StateEnd};
      if (walk_state != StateIdle) begin
        walker_consistent &= walk_started[walk_slot] && !ended_q[walk_slot];
      end
      if (walk_state == StateData) begin
        walker_consistent &= follows(
            first_q[walk_slot],
            last_group_q[walk_slot],
            last_sym_q[walk_slot],
            job_ctx_i[walk_slot],
            walk_group,
            walk_sym
        );
      end
      if (walk_state == StateEnd) begin
        walker_consistent &= killed_q[walk_slot] ||
            complete(first_q[walk_slot], last_group_q[walk_slot], last_sym_q[walk_slot],
                     job_ctx_i[walk_slot]);
      end
      for (int s = 0; s < Slots; s++) begin
        if (walk_started[s] && (walk_state == StateIdle || walk_slot != slot_t'(s))) begin
          walker_consistent &= first_q[s] && !ended_q[s];
        end
      end
    end

`ifdef FORMAL
    always_comb begin
      if (rst_ni) begin
        // Y segments in group and symbol order, the end marker after the last of them
        assert (!out_valid_o || out_kind inside {SegY, SegEoj});
        if (y_walked) begin
          assert (y_in_order);
        end
        if (eoj_walked) begin
          assert (eoj_in_order);
        end
        assert (walker_consistent);
      end
    end

    always_comb begin
      if (rst_ni) begin
        cover (eoj_walked && !killed_q[out_slot] && last_group_q[out_slot] != '0);
        cover (y_walked && !first_q[out_slot] && out_group != last_group_q[out_slot]);
      end
    end
`else
    int unsigned steps_checked = 0;
    int unsigned ends_checked = 0;

    always @(posedge clk_i) begin
      if (rst_ni && y_walked && !first_q[out_slot]) begin
        steps_checked <= steps_checked + 1;
      end
      if (rst_ni && eoj_walked && !killed_q[out_slot]) begin
        ends_checked <= ends_checked + 1;
      end
    end

    final begin
      $display("Y walk properties: %0d walk steps and %0d complete jobs checked", steps_checked,
               ends_checked);
      if (steps_checked == 0 || ends_checked == 0) begin
        $error("no Y walk step or no complete job reached");
      end
    end

    // verilog_format: off
    ywalk_kind_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o |-> out_kind inside {SegY, SegEoj});

    ywalk_in_order_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      y_walked |-> y_in_order);

    eoj_after_last_y_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      eoj_walked |-> eoj_in_order);

    ywalker_consistent_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      walker_consistent);
    // verilog_format: on
`endif
  end else begin : g_h
    localparam int unsigned BeatBytes = RdDataWidth / 8;
    localparam int unsigned WordsWidth = 8;

    typedef logic [WordsWidth-1:0] words_t;

    // basepoints of a group: lanes 0, 5, 10 and 15 at stride 5, lanes 0 and 15 at stride 15,
    // as far as the group's valid lanes reach
    function automatic logic [2:0] basepoints(job_ctx_t ctx, group_t group);
      lane_mask_t valid;
      valid = (group == ctx.groups - 1'b1) ? ctx.last_mask : '1;
      if (ctx.stride15) begin
        return 3'(valid[0]) + 3'(valid[15]);
      end
      return 3'(valid[0]) + 3'(valid[5]) + 3'(valid[10]) + 3'(valid[15]);
    endfunction

    // A frame carries two basepoints, so a group of three or four takes two H segments.
    function automatic logic two_segments(job_ctx_t ctx, group_t group);
      return basepoints(ctx, group) > 3'd2;
    endfunction

    function automatic logic [2:0] segment_basepoints(job_ctx_t ctx, group_t group, logic index);
      if (!two_segments(ctx, group)) begin
        return basepoints(ctx, group);
      end
      return index ? basepoints(ctx, group) - 3'd2 : 3'd2;
    endfunction

    // two staging words for each of the C = U + K vectors of every basepoint
    function automatic words_t segment_words(job_ctx_t ctx, group_t group, logic index);
      return words_t'(2) * words_t'(ctx.columns) * words_t'(segment_basepoints(ctx, group, index));
    endfunction

    // the H segment that follows the last one walked of a job
    function automatic logic is_next(logic first, group_t last_group, logic last_index,
                                     job_ctx_t ctx, group_t group, logic index);
      if (group >= ctx.groups) begin
        return 1'b0;
      end
      if (first) begin
        return group == '0 && !index;
      end
      if (!last_index && two_segments(ctx, last_group)) begin
        return group == last_group && index;
      end
      return group == last_group + 1'b1 && !index;
    endfunction

    // the last H segment walked of a job is the last one of the group
    function automatic logic group_walked(logic first, group_t last_group, logic last_index,
                                          job_ctx_t ctx, group_t group);
      return !first && group < ctx.groups && last_group == group &&
          last_index == two_segments(ctx, group);
    endfunction

    // per slot: no H segment walked since the start, the last one walked and where it ended
    logic [Slots-1:0] first_q;
    group_t [Slots-1:0] last_group_q;
    logic [Slots-1:0] last_index_q;
    addr_t [Slots-1:0] end_q;
    logic h_walked;

    assign h_walked = out_valid_o && out_kind == SegH;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        first_q <= '0;
      end else begin
        for (int s = 0; s < Slots; s++) begin
          if (job_start_i.valid && job_start_i.slot == slot_t'(s)) begin
            first_q[s] <= 1'b1;
          end else if (h_walked && out_slot == slot_t'(s)) begin
            first_q[s] <= 1'b0;
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (h_walked) begin
        last_group_q[out_slot] <= out_group;
        last_index_q[out_slot] <= out_index[0];
        end_q[out_slot] <= out_addr + addr_t'(out_beats) * addr_t'(BeatBytes);
      end
    end

    function automatic addr_t next_addr(slot_t slot);
      return first_q[slot] ? job_ctx_i[slot].h_base : end_q[slot];
    endfunction

    function automatic logic slot_next(slot_t slot, group_t group, logic index);
      return is_next(first_q[slot], last_group_q[slot], last_index_q[slot], job_ctx_i[slot], group,
                     index);
    endfunction

    function automatic logic slot_walked(slot_t slot, group_t group);
      return group_walked(first_q[slot], last_group_q[slot], last_index_q[slot], job_ctx_i[slot],
                          group);
    endfunction

    logic h_in_order;
    logic h_size_ok;
    logic h_addr_ok;

    assign h_in_order = out_index < SymWidth'(2) && slot_next(out_slot, out_group, out_index[0]);
    assign h_size_ok = words_t'(out_beats) == segment_words(
        job_ctx_i[out_slot], out_group, out_index[0]
    );
    assign h_addr_ok = out_addr == next_addr(out_slot);

    // the walker's place agrees with the H segments it walked
    slot_t other_slot;
    logic  walker_consistent;

    assign other_slot = ~walk_slot;

    always_comb begin
      walker_consistent = walk_state <= StateEnd;
      if (walk_state != StateIdle) begin
        walker_consistent &= walk_started[walk_slot];
      end
      if (walk_state inside {StateHead, StateLook, StateNext, StatePrefetch, StateData}) begin
        walker_consistent &= walk_group < job_ctx_i[walk_slot].groups;
      end
      if (walk_h_index) begin
        walker_consistent &= walk_state inside {StateHead, StateNext, StatePrefetch};
      end
      unique case (walk_state)
        StateHead: begin
          walker_consistent &= walk_group == '0 && slot_next(walk_slot, '0, walk_h_index);
        end
        StateLook: begin
          walker_consistent &= slot_walked(walk_slot, walk_group);
        end
        StateNext: begin
          walker_consistent &= slot_next(walk_slot, walk_group + 1'b1, walk_h_index);
        end
        StatePrefetch: begin
          walker_consistent &= walk_group == job_ctx_i[walk_slot].groups - 1'b1 &&
              slot_walked(walk_slot, walk_group) && walk_started[other_slot] &&
              !walk_h0_done[other_slot] && slot_next(other_slot, '0, walk_h_index);
        end
        StateData: begin
          walker_consistent &= slot_walked(
              walk_slot,
              (walk_group == job_ctx_i[walk_slot].groups - 1'b1) ? walk_group : walk_group + 1'b1
          );
        end
        default: ;
      endcase

      // a started slot the walker does not serve has walked its H(0) ahead or nothing, unless
      // it was killed during that
      for (int s = 0; s < Slots; s++) begin
        if (walk_started[s] && (walk_state == StateIdle
                                || (slot_t'(s) != walk_slot && walk_state != StatePrefetch))) begin
          walker_consistent &= walk_h0_done[s] ? slot_walked(slot_t'(s), '0) :
              first_q[s] || kill_q[s];
        end
        if (walk_started[s]) begin
          walker_consistent &= walk_h_ptr[s] == next_addr(slot_t'(s));
        end
      end
    end

`ifdef FORMAL
    always_comb begin
      if (rst_ni) begin
        // each H segment is the next of its job, C vectors a basepoint, where the last ended
        if (h_walked) begin
          assert (h_in_order);
          assert (h_size_ok);
          assert (h_addr_ok);
        end
        assert (walker_consistent);
      end
    end

    always_comb begin
      if (rst_ni) begin
        cover (h_walked && out_index[0] && job_ctx_i[out_slot].columns > job_ctx_i[out_slot].users);
        cover (h_walked && out_group != '0 && job_ctx_i[out_slot].stride15
               && job_ctx_i[out_slot].columns > job_ctx_i[out_slot].users);
        cover (h_walked && walk_state == StatePrefetch && !first_q[walk_slot]
               && job_ctx_i[out_slot].columns > job_ctx_i[out_slot].users);
      end
    end
`else
    int unsigned segments_checked = 0;
    int unsigned interference_checked = 0;

    always @(posedge clk_i) begin
      if (rst_ni && h_walked && !first_q[out_slot]) begin
        segments_checked <= segments_checked + 1;
        if (job_ctx_i[out_slot].columns > job_ctx_i[out_slot].users) begin
          interference_checked <= interference_checked + 1;
        end
      end
    end

    final begin
      $display("H layout properties: %0d H segments checked, %0d of them with interference vectors",
               segments_checked, interference_checked);
      if (segments_checked == 0 || interference_checked == 0) begin
        $error("no H segment or none with interference vectors reached");
      end
    end

    // verilog_format: off
    hlayout_in_order_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      h_walked |-> h_in_order);

    hlayout_size_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      h_walked |-> h_size_ok);

    hlayout_addr_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      h_walked |-> h_addr_ok);

    hlayout_walker_consistent_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
      walker_consistent);
    // verilog_format: on
`endif
  end

endmodule
