module tb;
  import lup_pkg::*;

  localparam cfg_t Cfg = CfgFr2;
  localparam int unsigned DescBytes = 128;
  localparam longint unsigned YOffset = 64'h80000;
  localparam longint ScenarioTimeout = 200000;

  `include "rd_dma_memory.svh"

  // H segments of a group in the 8-user builds: one H frame each, two basepoints a frame
  function automatic void h_shape(bit stride15, int basepoints, ref int seg_bps[$],
                                  ref int seg_index[$]);
    seg_bps.delete();
    seg_index.delete();
    if (stride15 || basepoints <= 2) begin
      seg_bps   = '{basepoints};
      seg_index = '{0};
    end else begin
      seg_bps   = '{2, basepoints - 2};
      seg_index = '{0, 1};
    end
  endfunction

  `include "rd_dma_streams.svh"
  `include "rd_dma_start.svh"

endmodule
