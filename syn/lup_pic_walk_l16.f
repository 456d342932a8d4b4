syn/lup_l16_defines.sv
rtl/lup_pkg.sv
rtl/common/lup_delay.sv
rtl/units/lup_pic_walk.sv
syn/lup_pic_walk_l16.sv
