+define+LUP_USERS=16
+define+LUP_WR_DATA_WIDTH=512
rtl/lup_pkg.sv
rtl/units/lup_eq.sv
syn/lup_eq_lane.sv
syn/lup_eq_lane_l16.sv
