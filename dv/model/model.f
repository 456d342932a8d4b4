dv/tb/lup_dv_pkg.sv
dv/model/lup_model_pkg.sv
