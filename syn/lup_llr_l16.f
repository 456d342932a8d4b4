syn/lup_l16_defines.sv
rtl/lup_pkg.sv
rtl/units/lup_bpu_tables_pkg.sv
rtl/common/lup_fifo.sv
rtl/common/lup_ram_sp.sv
rtl/common/lup_delay.sv
rtl/units/lup_llr_lane.sv
rtl/units/lup_llr_sinr.sv
rtl/units/lup_llr_soft.sv
rtl/units/lup_llr_queue.sv
rtl/units/lup_llr.sv
syn/lup_llr_l16.sv
