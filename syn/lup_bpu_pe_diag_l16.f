syn/lup_l16_defines.sv
rtl/lup_pkg.sv
rtl/units/lup_bpu_pkg.sv
rtl/units/lup_bpu_tables_pkg.sv
rtl/units/lup_bpu_rsqrt.sv
rtl/units/lup_bpu_pe_diag.sv
syn/lup_bpu_pe_diag_l16.sv
