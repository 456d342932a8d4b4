module lup_rd_dma_walk_formal
  import lup_pkg::*;
(
  input logic                            clk_i,
  input logic                            rst_ni,
  input job_ctx_array_t                  job_ctx_i,
  input job_start_t                      job_start_i,
  input logic           [     Slots-1:0] kill_i,
  input logic                            stg_free_valid_i,
  input logic           [StgAddrWidth:0] stg_free_words_i,
  input logic                            seg_done_i,
  input slot_t                           seg_done_slot_i,
  input logic                            out_ready_i
);

  // the walked segment as the read DMA of the 8-user builds defines it
  typedef struct packed {
    seg_kind_e                kind;
    slot_t                    slot;
    group_t                   group;
    logic [SymWidth-1:0]      index;
    addr_t                    addr;
    logic [SegBeatsWidth-1:0] beats;
    logic [StgAddrWidth-1:0]  base;
  } walk_seg_t;

  logic out_valid;
  walk_seg_t out;
  logic [Slots-1:0] busy;

  lup_rd_dma_walk #(
    .walk_seg_t(walk_seg_t),
    .SegCredits(32),
    .WithH     (1'b1)
  ) u_walk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .job_ctx_i       (job_ctx_i),
    .job_start_i     (job_start_i),
    .kill_i          (kill_i),
    .stg_free_valid_i(stg_free_valid_i),
    .stg_free_words_i(stg_free_words_i),
    .seg_done_i      (seg_done_i),
    .seg_done_slot_i (seg_done_slot_i),
    .out_valid_o     (out_valid),
    .out_ready_i     (out_ready_i),
    .out_o           (out),
    .busy_o          (busy)
  );

endmodule
