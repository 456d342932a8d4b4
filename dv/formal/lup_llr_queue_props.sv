module lup_llr_queue_props
  import lup_pkg::*;
#(
  parameter int unsigned QueueEntries = 32,
  parameter int unsigned HeadBits = 32,
  parameter int unsigned EntryWidth = $clog2(QueueEntries),
  parameter int unsigned CountWidth = $clog2(QueueEntries + 1)
) (
  input logic                         clk_i,
  input logic                         rst_ni,
  input logic                         push_i,
  input logic                         push_eoj_i,
  input slot_t                        push_slot_i,
  input group_t                       push_group_i,
  input logic   [       SymWidth-1:0] push_symbol_i,
  input logic   [   UserIdxWidth-1:0] push_user_i,
  input logic   [ChunkCountWidth-1:0] push_nbytes_i,
  input logic   [        QmWidth-1:0] push_bits_i,
  input logic                         word_write_i,
  input logic                         chunk_valid_o,
  input logic                         chunk_ready_i,
  input chunk_t                       chunk_o,
  input logic                         credit_valid_o,
  input logic   [   UserCntWidth-1:0] credit_entries_o,
  // header queue and output stage
  input logic   [       HeadBits-1:0] head_mem        [QueueEntries],
  input logic   [     EntryWidth-1:0] head_rd_ptr,
  input logic   [     EntryWidth-1:0] head_wr_ptr,
  input logic   [     CountWidth-1:0] head_count,
  input logic                         head_ready,
  input logic                         head_pop,
  input logic                         out_have,
  input logic   [       HeadBits-1:0] out_head,
  // chunk data slots
  input logic   [     EntryWidth-1:0] wr_entry,
  input logic   [     EntryWidth-1:0] rd_entry,
  input logic   [     CountWidth-1:0] data_count,
  input logic                         reading,
  input logic                         release_entry,
  input logic   [                3:0] pending,
  input logic                         arriving
);

  localparam int unsigned OpenWidth = CountWidth + 1;

  // a queue entry as the design keeps it
  typedef struct packed {
    logic                       eoj;
    slot_t                      slot;
    group_t                     group;
    logic [SymWidth-1:0]        symbol;
    logic [UserIdxWidth-1:0]    user;
    logic [ChunkCountWidth-1:0] nbytes;
    logic [QmWidth-1:0]         bits;
  } head_view_t;

  // the fields an entry keeps from the push to the output
  typedef struct packed {
    logic                       eoj;
    slot_t                      slot;
    group_t                     group;
    logic [SymWidth-1:0]        symbol;
    logic [UserIdxWidth-1:0]    user;
    logic [ChunkCountWidth-1:0] nbytes;
  } entry_key_t;

  if (QueueEntries != 2 ** EntryWidth) begin : g_depth
    $error("lup_llr_queue_props: the queue depth must be a power of two");
  end

  if ($bits(head_view_t) != HeadBits) begin : g_layout
    $error("lup_llr_queue_props: queue entry layout differs from the design");
  end

  function automatic entry_key_t key_of_head(logic [HeadBits-1:0] bits);
    head_view_t view;
    view = head_view_t'(bits);
    return '{view.eoj, view.slot, view.group, view.symbol, view.user, view.nbytes};
  endfunction

  // end-of-job tokens carry their slot only, chunks 2, 4, 6 or 8 bits of each LLR
  function automatic logic head_ok(logic [HeadBits-1:0] bits);
    head_view_t view;
    view = head_view_t'(bits);
    return view.eoj ? view.group == '0 && view.symbol == '0 && view.user == '0
                      && view.nbytes == '0 && view.bits == '0
                    : view.bits inside {QmWidth'(2), QmWidth'(4), QmWidth'(6), QmWidth'(8)};
  endfunction

  entry_key_t push_key;
  entry_key_t out_key;
  logic leave;
  logic bits_ok;

  assign bits_ok = push_bits_i inside {QmWidth'(2), QmWidth'(4), QmWidth'(6), QmWidth'(8)};

  assign leave = chunk_valid_o && chunk_ready_i;
  assign out_key = '{
          chunk_o.eoj,
          chunk_o.slot,
          chunk_o.group,
          chunk_o.symbol,
          chunk_o.user,
          chunk_o.nbytes
      };

  always_comb begin
    push_key = '0;
    push_key.eoj = push_eoj_i;
    push_key.slot = push_slot_i;
    if (!push_eoj_i) begin
      push_key.group  = push_group_i;
      push_key.symbol = push_symbol_i;
      push_key.user   = push_user_i;
      push_key.nbytes = push_nbytes_i;
    end
  end

  // entries pushed and not yet out, and the feeder's view: pushed less credits returned
  logic settled_q;
  logic [OpenWidth-1:0] held_q;
  logic left_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      left_q <= 1'b0;
    end else begin
      held_q <= held_q + OpenWidth'(push_i) - (credit_valid_o ? OpenWidth'(credit_entries_o) : '0);
      left_q <= leave;
    end
  end

  // one tracked entry, from the push to the output, with the data slot written for it
  typedef struct packed {
    entry_key_t            key;
    logic [EntryWidth-1:0] entry;
  } track_key_t;

  logic [OpenWidth-1:0] open_q;
  logic tracked_q;
  track_key_t track_q;
  entry_key_t key_q;
  logic [OpenWidth-1:0] ahead_q;
  logic [EntryWidth-1:0] entry_q;

  lup_track_props #(
    .key_t    (track_key_t),
    .OpenWidth(OpenWidth),
    .PickEvery(4)
  ) u_track (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .in_i    (push_i),
    .in_key_i(track_key_t'{push_key, wr_entry}),
    .out_i   (leave),
    .pick_i  (),
    .open_o  (open_q),
    .held_o  (tracked_q),
    .key_o   (track_q),
    .ahead_o (ahead_q)
  );

  assign key_q   = track_q.key;
  assign entry_q = track_q.entry;

  // the tracked chunk is the one whose words are read now
  logic tracked_read;

  assign tracked_read = tracked_q && !key_q.eoj && reading
      && (head_pop ? ahead_q == OpenWidth'(out_have) : out_have && ahead_q == '0);

  // Accounting of the header queue and the data slots, and the place of the tracked entry,
  // which make the properties inductive. A chunk holds its data slot from its push until
  // its last word is read.
  logic queue_consistent;
  logic tracked_consistent;
  logic slots_consistent;
  logic [OpenWidth-1:0] position;
  logic [OpenWidth-1:0] slots_held;
  logic [OpenWidth-1:0] slots_ahead;
  logic out_holds_slot;

  function automatic logic is_chunk(logic [HeadBits-1:0] bits);
    head_view_t view;
    view = head_view_t'(bits);
    return !view.eoj;
  endfunction

  always_comb begin
    queue_consistent = head_count <= CountWidth'(QueueEntries)
        && head_wr_ptr == EntryWidth'(head_rd_ptr + head_count)
        && (settled_q ? head_ready == (head_count != CountWidth'(QueueEntries))
                      : !head_ready && head_count == '0 && !out_have)
        && open_q == OpenWidth'(head_count) + OpenWidth'(out_have)
        && held_q == open_q + OpenWidth'(left_q)
        && credit_valid_o == left_q
        && held_q <= OpenWidth'(QueueEntries)
        && (!out_have || head_ok(out_head));
    for (int i = 0; i < QueueEntries; i++) begin
      if (OpenWidth'(EntryWidth'(i - head_rd_ptr)) < OpenWidth'(head_count)) begin
        queue_consistent &= head_ok(head_mem[i]);
      end
    end
    if (!out_have) begin
      queue_consistent &= pending == '0 && !arriving;
    end

    tracked_consistent = ahead_q < open_q;
    position = ahead_q;
    if (position < OpenWidth'(out_have)) begin
      tracked_consistent &= key_of_head(out_head) == key_q;
    end else begin
      position -= OpenWidth'(out_have);
      tracked_consistent &= key_of_head(head_mem[EntryWidth'(head_rd_ptr+position)]) == key_q;
    end

    out_holds_slot = out_have && is_chunk(out_head) && pending != '0;
    slots_held = OpenWidth'(out_holds_slot);
    slots_ahead = OpenWidth'(out_holds_slot);
    for (int j = 0; j < QueueEntries; j++) begin
      if (OpenWidth'(j) < OpenWidth'(head_count) && is_chunk(
              head_mem[EntryWidth'(head_rd_ptr+j)]
          )) begin
        slots_held += 1'b1;
        if (OpenWidth'(j) + OpenWidth'(out_have) < ahead_q) begin
          slots_ahead += 1'b1;
        end
      end
    end
    slots_consistent = wr_entry == EntryWidth'(rd_entry + EntryWidth'(slots_held))
        && OpenWidth'(data_count) == slots_held
        && (!out_have || is_chunk(out_head) || pending == '0);
    if (tracked_q && !key_q.eoj) begin
      if (ahead_q == '0 && out_have) begin
        slots_consistent &= pending == '0 || rd_entry == entry_q;
      end else begin
        slots_consistent &= entry_q == EntryWidth'(rd_entry + EntryWidth'(slots_ahead));
      end
    end
  end

  lup_reset_props u_reset (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .settled_o(settled_q)
  );

`ifdef FORMAL
  // The LLR walk pushes an entry, or writes the words of its next chunk, only with a
  // credit in hand, and its pipeline is empty in the first cycle out of reset. A chunk
  // carries 2, 4, 6 or 8 bits of each LLR.
  always_comb begin
    if (rst_ni) begin
      if (push_i || word_write_i) begin
        assume (settled_q && held_q < OpenWidth'(QueueEntries));
      end
      if (push_i && !push_eoj_i) begin
        assume (bits_ok);
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (queue_consistent);
`ifdef PROVE_ORDER
      // entries leave in push order, each exactly once and unchanged
      if (push_i) begin
        assert (head_ready);
      end
      if (leave) begin
        assert (open_q != '0);
      end
      if (leave && tracked_q && ahead_q == '0) begin
        assert (out_key == key_q);
      end
      if (tracked_q) begin
        assert (tracked_consistent);
      end
`endif
`ifdef PROVE_CREDIT
      // one credit of one entry in the cycle after each entry leaves
      assert (credit_valid_o == left_q);
      if (credit_valid_o) begin
        assert (credit_entries_o == UserCntWidth'(1));
      end
      assert (held_q == open_q + OpenWidth'(credit_valid_o));
`endif
`ifdef PROVE_DATA
      // a chunk's words are read from the data slot written for it
      if (tracked_read) begin
        assert (rd_entry == entry_q);
      end
      assert (slots_consistent);
      if (tracked_q) begin
        assert (tracked_consistent);
      end
`endif
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (leave && tracked_q && ahead_q == OpenWidth'(0) && !key_q.eoj);
      cover (leave && tracked_q && ahead_q == OpenWidth'(0) && key_q.eoj);
      cover (held_q == OpenWidth'(QueueEntries) && credit_valid_o);
    end
  end
`else
  int unsigned entries_checked = 0;
  int unsigned tokens_checked = 0;
  int unsigned reads_checked = 0;

  always @(posedge clk_i) begin
    if (rst_ni && leave && tracked_q && ahead_q == '0) begin
      entries_checked <= entries_checked + 1;
      if (key_q.eoj) begin
        tokens_checked <= tokens_checked + 1;
      end
    end
    if (rst_ni && tracked_read) begin
      reads_checked <= reads_checked + 1;
    end
  end

  final begin
    $display("LLR queue properties: %0d entries, %0d end-of-job tokens and %0d reads checked",
             entries_checked, tokens_checked, reads_checked);
    if (entries_checked == 0 || tokens_checked == 0 || reads_checked == 0) begin
      $error("no tracked chunk, end-of-job token or chunk read reached");
    end
  end

  // verilog_format: off
  entry_taken_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_i |-> head_ready);

  entry_not_invented_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    leave |-> open_q != '0);

  entry_in_order_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    leave && tracked_q && ahead_q == '0 |-> out_key == key_q);

  credit_per_entry_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    credit_valid_o == left_q && (!credit_valid_o || credit_entries_o == UserCntWidth'(1))
    && held_q == open_q + OpenWidth'(credit_valid_o));

  data_slot_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tracked_read |-> rd_entry == entry_q);

  queue_consistent_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    queue_consistent);

  slots_consistent_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    slots_consistent);

  tracked_consistent_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tracked_q |-> tracked_consistent);

  // the bench must keep the assumptions of the proof
  push_with_credit_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_i || word_write_i |-> settled_q && held_q < OpenWidth'(QueueEntries));

  chunk_bits_a : assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_i && !push_eoj_i |-> bits_ok);
  // verilog_format: on
`endif

endmodule
