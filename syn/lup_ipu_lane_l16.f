syn/lup_l16_defines.sv
rtl/lup_pkg.sv
rtl/units/lup_ipu_pkg.sv
rtl/units/lup_ipu_lane.sv
syn/lup_ipu_lane_l16.sv
