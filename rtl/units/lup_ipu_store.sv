module lup_ipu_store
  import lup_pkg::*;
  import lup_ipu_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic        [      Slots-1:0] kill_i,
  input  unit_idx_t                     unit_i,
  input  bpu_out_t                      bpu_i,
  input  logic                          in_valid_i,
  input  logic                          in_sof_i,
  input  logic                          in_eof_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input  frame_tag_t                    in_tag_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                          in_eoj_i,
  input  slot_t                         in_eoj_slot_i,
  input  logic        [AntIdxWidth-1:0] row_q_i,
  input  logic                          s3_valid_i,
  input  logic                          s3_eof_i,
  input  frame_kind_e                   s3_kind_i,
  input  logic                          frame_pending_i,
  output logic                          w_free_o,
  output bpu_halves_t                   half_ready_o,
  output logic        [      Slots-1:0] held_o,
  output user_vec_t                     row_o,
  output term_t                         term_o,
  output soft_store_t                   soft_o
);

  localparam int unsigned RowWidth = $bits(user_vec_t);

  // half state
  half_t [Halves-1:0] half_q;
  user_terms_t [Halves-1:0] half_terms_q;
  soft_store_t [Halves-1:0] half_soft_q;
  logic fill_half_q;
  logic [AntIdxWidth-1:0] fill_row_q;

  // lookup of the sample's half
  logic [AntIdxWidth-1:0] row;
  logic y_frame;
  logic [Bpus-1:0] needed;
  logic lookup;
  logic [Halves-1:0] match;

  assign row     = in_sof_i ? '0 : row_q_i;
  assign y_frame = in_valid_i && in_tag_i.kind == FrameY;
  assign needed  = units_needed(in_tag_i.stride15, in_tag_i.pair, in_tag_i.lane_mask);
  assign lookup  = y_frame && needed[unit_i];

  always_comb begin
    for (int h = 0; h < Halves; h++) begin
      match[h] = lookup && (half_q[h].state == HalfReady || half_q[h].state == HalfInUse) &&
                 half_q[h].slot == in_tag_i.slot && half_q[h].group == in_tag_i.group &&
                 half_q[h].set == in_tag_i.set;
    end
  end

  // the first row of a matrix claims a free half and is written into it in the same cycle
  logic filling;
  logic fill_half;
  logic [AntIdxWidth-1:0] fill_row;

  always_comb begin
    filling = half_q[0].state == HalfFilling || half_q[1].state == HalfFilling;
    if (filling) begin
      fill_half = fill_half_q;
      fill_row  = fill_row_q;
    end else begin
      fill_half = half_q[0].state != HalfFree;
      fill_row  = '0;
    end
  end

  // matrix halves, written by the basepoint unit and read in step with the samples
  user_vec_t [Halves-1:0] rdata;

  for (genvar h = 0; h < Halves; h++) begin : g_half
    logic write;
    logic req;
    logic [AntIdxWidth-1:0] addr;
    logic [RowWidth-1:0] rdata_raw;

    assign write = bpu_i.row_valid && fill_half == h;
    assign req   = write || match[h];
    assign addr  = write ? fill_row : row;

    lup_ram_sp #(
      .Depth(Antennas),
      .Width(RowWidth)
    ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (req),
      .we_i   (write),
      .addr_i (addr),
      .wdata_i(bpu_i.row),
      .rdata_o(rdata_raw)
    );

    assign rdata[h] = user_vec_t'(rdata_raw);
  end

  // half state machine
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_q      <= '0;
      fill_half_q <= '0;
      fill_row_q  <= '0;
    end else begin
      // first row claims a free half
      if (bpu_i.row_valid && !filling) begin
        half_q[fill_half].state <= HalfFilling;
        half_q[fill_half].slot  <= bpu_i.slot;
        half_q[fill_half].group <= bpu_i.group;
        half_q[fill_half].set   <= bpu_i.set;
        fill_half_q             <= fill_half;
      end
      if (bpu_i.row_valid) begin
        fill_row_q <= fill_row + 1'b1;
      end

      // terms close the half, or free it when the job was killed
      if (bpu_i.terms_valid && filling) begin
        half_q[fill_half_q].state <= kill_i[half_q[fill_half_q].slot] ? HalfFree : HalfReady;
      end

      for (int h = 0; h < Halves; h++) begin
        if (match[h] && half_q[h].state == HalfReady) begin
          half_q[h].state <= HalfInUse;
        end
        if (match[h] && in_eof_i && in_tag_i.last) begin
          half_q[h].state <= HalfFree;
        end
        if (in_eoj_i && half_q[h].slot == in_eoj_slot_i &&
            (half_q[h].state == HalfReady || half_q[h].state == HalfInUse)) begin
          half_q[h].state <= HalfFree;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (bpu_i.terms_valid) begin
      half_terms_q[fill_half_q] <= bpu_i.terms;
      half_soft_q[fill_half_q]  <= soft_pack(bpu_i.soft_terms);
    end
  end

  // half status and the slots that the unit holds
  always_comb begin
    held_o   = '0;
    w_free_o = half_q[0].state == HalfFree || half_q[1].state == HalfFree;
    for (int h = 0; h < Halves; h++) begin
      half_ready_o[h].valid = half_q[h].state == HalfReady || half_q[h].state == HalfInUse;
      half_ready_o[h].slot  = half_q[h].slot;
      half_ready_o[h].group = half_q[h].group;
      half_ready_o[h].set   = half_q[h].set;
      if (half_q[h].state != HalfFree) begin
        held_o[half_q[h].slot] = 1'b1;
      end
    end
  end

  // stage 1: the row and the terms of the sample's user
  // the match of half 0 is kept beside that of half 1, which alone selects the row
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Halves-1:0] s1_match_q;
  /* verilator lint_on UNUSEDSIGNAL */
  term_t term_s1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_match_q <= '0;
    end else begin
      s1_match_q <= match;
    end
  end

  // The matched half never takes a write, so its terms are read a cycle ahead of the rows.
  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      term_s1_q <= half_terms_q[match[1]][UserIdxWidth'(row)];
    end
  end

  assign row_o  = s1_match_q[1] ? rdata[1] : rdata[0];
  assign term_o = term_s1_q;

  // the half that each Y frame read, taken at its last sample and shown with its eof
  logic frame_end;
  logic soft_end;
  logic frame_used_q;
  logic frame_half_q;
  logic soft_used_q;
  logic soft_half_q;

  assign frame_end = y_frame && in_eof_i;
  assign soft_end  = s3_valid_i && s3_eof_i && s3_kind_i == FrameY;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      soft_used_q <= 1'b0;
    end else if (soft_end) begin
      soft_used_q <= frame_used_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (frame_end) begin
      frame_used_q <= |match;
      frame_half_q <= match[1];
    end
    if (soft_end) begin
      soft_half_q <= frame_half_q;
    end
  end

  // A released half keeps its soft terms for at least the 64 rows of its next build, so they are
  // read at the output without a copy.
  assign soft_o = soft_used_q ? half_soft_q[soft_half_q] : '0;

  // assertions
  // verilog_format: off
  one_half_matched_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup |-> $onehot(match))
  else $error("lup_ipu_store: Y frame without exactly one matching half of unit %0d", unit_i);

  fill_into_free_half_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bpu_i.row_valid && !(half_q[0].state == HalfFilling || half_q[1].state == HalfFilling) |->
    half_q[0].state == HalfFree || half_q[1].state == HalfFree)
  else $error("lup_ipu_store: unit %0d wrote a row without a free half", unit_i);

  terms_close_full_half_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bpu_i.terms_valid |-> (half_q[0].state == HalfFilling || half_q[1].state == HalfFilling) &&
                          fill_row_q == '0)
  else $error("lup_ipu_store: unit %0d closed a half without 64 rows", unit_i);

  for (genvar h = 0; h < Halves; h++) begin : g_half_check
    free_left_by_fill_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      half_q[h].state == HalfFree |=> half_q[h].state inside {HalfFree, HalfFilling})
    else $error("lup_ipu_store: half left free other than by filling");

    filling_left_by_terms_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      half_q[h].state == HalfFilling |=> half_q[h].state inside {HalfFilling, HalfReady, HalfFree})
    else $error("lup_ipu_store: half left filling other than by its terms");

    in_use_left_by_release_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      half_q[h].state == HalfInUse |=> half_q[h].state inside {HalfInUse, HalfFree})
    else $error("lup_ipu_store: half left in use other than by release");
  end

  soft_terms_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bpu_i.terms_valid && frame_pending_i && frame_used_q |-> fill_half_q != frame_half_q)
  else $error("lup_ipu_store: unit %0d overwrote soft terms before the frame's soft output",
              unit_i);
  // verilog_format: on

endmodule
