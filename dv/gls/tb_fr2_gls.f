-f rtl/lup_sim_macros.f
rtl/lup_pkg.sv
-f dv/model/model.f
+incdir+dv/tb
dv/tb/lup_tb_pkg.sv
dv/tb/lup_sb_pkg.sv
dv/tb/lup_axi_mem.sv
dv/tb/lup_apb_host.sv
dv/tb/tb.sv
dv/gls/lup_gls_check.sv
dv/gls/lup_gls_bind.sv
