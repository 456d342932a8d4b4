+define+LUP_USERS=16
+define+LUP_WR_DATA_WIDTH=512
-f dv/unit/bpu/unit.f
dv/unit/bpu/tb_l16.sv
