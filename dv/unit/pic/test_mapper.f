+incdir+dv/unit/common
rtl/lup_pkg.sv
rtl/units/lup_pic_tables_pkg.sv
rtl/units/lup_pic_mapper.sv
dv/tb/lup_dv_pkg.sv
dv/model/lup_model_pkg.sv
dv/unit/pic/tb_mapper.sv
