+incdir+dv/unit/common
rtl/lup_pkg.sv
rtl/units/lup_bpu_tables_pkg.sv
rtl/units/lup_llr_sinr.sv
dv/tb/lup_dv_pkg.sv
dv/model/lup_model_pkg.sv
dv/unit/llr/tb_sinr.sv
