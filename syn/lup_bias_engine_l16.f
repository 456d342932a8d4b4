syn/lup_l16_defines.sv
rtl/lup_pkg.sv
rtl/units/lup_bpu_pkg.sv
rtl/units/lup_bpu_tables_pkg.sv
rtl/units/lup_bias_engine.sv
syn/lup_bias_engine_l16.sv
