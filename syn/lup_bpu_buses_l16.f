syn/lup_l16_defines.sv
rtl/lup_pkg.sv
rtl/units/lup_bpu_pkg.sv
rtl/units/lup_bpu_buses.sv
syn/lup_bpu_buses_l16.sv
