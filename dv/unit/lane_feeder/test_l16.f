+define+LUP_USERS=16
+define+LUP_WR_DATA_WIDTH=512
-f dv/unit/lane_feeder/unit.f
dv/unit/lane_feeder/tb_l16.sv
