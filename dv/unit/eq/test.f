+incdir+dv/unit/common
rtl/lup_pkg.sv
rtl/units/lup_eq.sv
dv/tb/lup_dv_pkg.sv
dv/model/lup_model_pkg.sv
dv/unit/eq/tb.sv
