+incdir+dv/unit/common
rtl/lup_pkg.sv
rtl/units/lup_pic_tables_pkg.sv
rtl/units/lup_pic_mapper.sv
dv/unit/pic/tb_mapper.sv
