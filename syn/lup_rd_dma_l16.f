syn/lup_l16_defines.sv
rtl/lup_pkg.sv
rtl/common/lup_skid.sv
rtl/common/lup_fifo.sv
rtl/units/lup_rd_dma_credit.sv
rtl/units/lup_rd_dma_walk.sv
rtl/units/lup_rd_dma_hwalk.sv
rtl/units/lup_rd_dma_split.sv
rtl/units/lup_rd_dma_hstream.sv
rtl/units/lup_rd_dma.sv
syn/lup_rd_dma_l16.sv
