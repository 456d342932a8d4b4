+incdir+dv/unit/common
rtl/common/lup_fifo.sv
dv/unit/common/fifo/tb.sv
