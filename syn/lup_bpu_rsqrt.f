rtl/units/lup_bpu_tables_pkg.sv
rtl/units/lup_bpu_rsqrt.sv
