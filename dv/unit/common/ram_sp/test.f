rtl/common/macros/fakeram7_64x256.sv
rtl/common/macros/fakeram7_256x256.sv
rtl/common/lup_ram_sp.sv
dv/unit/common/ram_sp/ram_check.sv
dv/unit/common/ram_sp/tb.sv
