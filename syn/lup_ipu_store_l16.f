syn/lup_l16_defines.sv
rtl/lup_pkg.sv
rtl/common/lup_ram_sp.sv
rtl/units/lup_ipu_pkg.sv
rtl/units/lup_ipu_store.sv
syn/lup_ipu_store_l16.sv
