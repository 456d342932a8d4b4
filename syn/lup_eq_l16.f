syn/lup_l16_defines.sv
rtl/lup_pkg.sv
rtl/units/lup_eq.sv
syn/lup_eq_lane.sv
syn/lup_eq_lane_l16.sv
