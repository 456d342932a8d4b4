rtl/lup_pkg.sv
rtl/common/lup_fifo.sv
rtl/units/lup_llr_lane.sv
rtl/units/lup_llr.sv
