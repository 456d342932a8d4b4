rtl/lup_pkg.sv
-f dv/model/model.f
dv/tb/lup_tb_pkg.sv
dv/tb/lup_sb_pkg.sv
dv/tb/tb_accuracy.sv
