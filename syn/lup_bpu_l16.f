syn/lup_l16_defines.sv
rtl/lup_pkg.sv
rtl/units/lup_bpu_pkg.sv
rtl/units/lup_bpu_tables_pkg.sv
rtl/common/lup_ram_sp.sv
rtl/common/lup_delay.sv
rtl/units/lup_bpu_rsqrt.sv
rtl/units/lup_bpu_pe_diag.sv
rtl/units/lup_bpu_pe_offdiag.sv
rtl/units/lup_bpu_buses.sv
rtl/units/lup_bpu_array.sv
rtl/units/lup_bpu_ctrl.sv
rtl/units/lup_bias_engine.sv
rtl/units/lup_bpu_feed.sv
rtl/units/lup_bpu.sv
syn/lup_bpu_l16.sv
