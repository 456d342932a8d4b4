+define+LUP_USERS=16
+define+LUP_WR_DATA_WIDTH=512
-f dv/unit/rd_dma/unit.f
dv/unit/rd_dma/tb_l16.sv
