syn/lup_l16_defines.sv
rtl/lup_pkg.sv
rtl/units/lup_bpu_pkg.sv
rtl/units/lup_bpu_ctrl.sv
syn/lup_bpu_ctrl_l16.sv
