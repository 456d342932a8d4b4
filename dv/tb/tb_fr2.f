-f rtl/lup_sim_macros.f
-f rtl/lup_fr2.f
-f dv/model/model.f
+incdir+dv/tb
dv/tb/lup_tb_pkg.sv
dv/tb/lup_sb_pkg.sv
dv/tb/lup_axi_mem.sv
dv/tb/lup_apb_host.sv
dv/tb/tb.sv
