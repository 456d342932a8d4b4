module lup_llr_queue_formal
  import lup_pkg::*;
#(
  parameter int unsigned Entries = 4
) (
  input logic                                               clk_i,
  input logic                                               rst_ni,
  input logic                                               push_i,
  input logic                                               push_eoj_i,
  input slot_t                                              push_slot_i,
  input group_t                                             push_group_i,
  input logic   [    SymWidth-1:0]                          push_symbol_i,
  input logic   [UserIdxWidth-1:0]                          push_user_i,
  input logic   [             7:0]                          push_nbytes_i,
  input logic   [     QmWidth-1:0]                          push_bits_i,
  input logic                                               word_write_i,
  input logic   [             1:0]                          word_idx_i,
  input logic   [             1:0][Lanes-1:0][LlrWidth-1:0] word_i,
  input logic                                               chunk_ready_i
);

  function automatic cfg_t formal_cfg();
    cfg_t cfg;
    cfg = CfgFr1;
    cfg.llr_queue_entries = 8'(Entries);
    return cfg;
  endfunction

  localparam cfg_t Cfg = formal_cfg();

  logic chunk_valid;
  chunk_t chunk;
  logic credit_valid;
  logic [UserCntWidth-1:0] credit_entries;

  lup_llr_queue #(
    .Cfg(Cfg)
  ) u_queue (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .push_i          (push_i),
    .push_eoj_i      (push_eoj_i),
    .push_slot_i     (push_slot_i),
    .push_group_i    (push_group_i),
    .push_symbol_i   (push_symbol_i),
    .push_user_i     (push_user_i),
    .push_nbytes_i   (push_nbytes_i),
    .push_bits_i     (push_bits_i),
    .word_write_i    (word_write_i),
    .word_idx_i      (word_idx_i),
    .word_i          (word_i),
    .chunk_valid_o   (chunk_valid),
    .chunk_ready_i   (chunk_ready_i),
    .chunk_o         (chunk),
    .credit_valid_o  (credit_valid),
    .credit_entries_o(credit_entries)
  );

  logic unused_outputs;
  assign unused_outputs = ^{chunk_valid, chunk, credit_valid, credit_entries};

endmodule
