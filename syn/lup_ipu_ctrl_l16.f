syn/lup_l16_defines.sv
rtl/lup_pkg.sv
rtl/units/lup_ipu_pkg.sv
rtl/units/lup_ipu_ctrl.sv
syn/lup_ipu_ctrl_l16.sv
