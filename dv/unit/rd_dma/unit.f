--timescale 1ns/1ps
+incdir+dv/unit/rd_dma
+incdir+dv/unit/common
rtl/lup_pkg.sv
rtl/common/lup_fifo.sv
rtl/common/lup_skid.sv
rtl/units/lup_rd_dma_credit.sv
rtl/units/lup_rd_dma_walk.sv
rtl/units/lup_rd_dma_hwalk.sv
rtl/units/lup_rd_dma_split.sv
rtl/units/lup_rd_dma_hstream.sv
rtl/units/lup_rd_dma.sv
