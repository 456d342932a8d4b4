+incdir+dv/unit/common
rtl/lup_pkg.sv
rtl/units/lup_bpu_tables_pkg.sv
rtl/units/lup_llr_sinr.sv
dv/unit/llr/tb_sinr.sv
