module tb_l16;
  import lup_pkg::*;

  localparam cfg_t Cfg = CfgL16;
  localparam int unsigned DescBytes = 256;
  localparam longint unsigned YOffset = 64'h400000;
  localparam longint ScenarioTimeout = 400000;

  `include "rd_dma_memory.svh"

  // H segments of a group in the 16-layer build: one basepoint each, named by its unit
  function automatic void h_shape(bit stride15, int basepoints, ref int seg_bps[$],
                                  ref int seg_index[$]);
    seg_bps.delete();
    seg_index.delete();
    for (int i = 0; i < basepoints; i++) begin
      seg_bps.push_back(1);
      seg_index.push_back(stride15 ? 3 * i : i);
    end
  endfunction

  `include "rd_dma_streams.svh"
  `include "rd_dma_start.svh"

endmodule
