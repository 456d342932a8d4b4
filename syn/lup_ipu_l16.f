+define+LUP_USERS=16
+define+LUP_WR_DATA_WIDTH=512
rtl/lup_pkg.sv
rtl/common/lup_ram_sp.sv
rtl/units/lup_ipu.sv
syn/lup_ipu_l16.sv
