+incdir+dv/unit/common
rtl/lup_pkg.sv
rtl/common/lup_delay.sv
rtl/units/lup_pic_tables_pkg.sv
rtl/units/lup_pic_mapper.sv
rtl/units/lup_pic_lane.sv
rtl/units/lup_pic_walk.sv
rtl/units/lup_pic.sv
dv/tb/lup_dv_pkg.sv
dv/model/lup_model_pkg.sv
dv/unit/pic/tb.sv
