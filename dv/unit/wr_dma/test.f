+incdir+dv/unit/common
rtl/lup_pkg.sv
rtl/common/lup_skid.sv
rtl/common/lup_fifo.sv
rtl/units/lup_wr_dma_offset.sv
rtl/units/lup_wr_dma_pack.sv
rtl/units/lup_wr_dma.sv
dv/unit/wr_dma/tb.sv
