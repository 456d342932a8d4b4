+define+LUP_USERS=16
+define+LUP_WR_DATA_WIDTH=512
-f dv/unit/job_engine/test.f
dv/unit/job_engine/tb_l16.sv
