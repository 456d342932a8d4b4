rtl/lup_pkg.sv
rtl/units/lup_eq.sv
syn/lup_eq_lane.sv
syn/lup_eq_lane_fr1.sv
