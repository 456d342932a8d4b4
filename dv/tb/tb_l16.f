+define+LUP_FR1
+define+LUP_L16
-f rtl/lup_sim_macros.f
-f rtl/lup_l16.f
-f dv/model/model.f
+incdir+dv/tb
dv/tb/lup_tb_pkg.sv
dv/tb/lup_sb_pkg.sv
dv/tb/lup_axi_mem.sv
dv/tb/lup_apb_host.sv
dv/tb/tb.sv
