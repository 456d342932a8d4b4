+incdir+dv/unit/common
rtl/lup_pkg.sv
rtl/units/lup_bpu_tables_pkg.sv
rtl/common/macros/fakeram7_64x256.sv
rtl/common/macros/fakeram7_256x256.sv
rtl/common/lup_fifo.sv
rtl/common/lup_ram_sp.sv
rtl/common/lup_delay.sv
rtl/units/lup_llr_lane.sv
rtl/units/lup_llr_sinr.sv
rtl/units/lup_llr_soft.sv
rtl/units/lup_llr_queue.sv
rtl/units/lup_llr.sv
dv/tb/lup_dv_pkg.sv
dv/model/lup_model_pkg.sv
dv/unit/llr/tb.sv
