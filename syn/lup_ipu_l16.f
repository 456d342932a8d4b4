syn/lup_l16_defines.sv
rtl/lup_pkg.sv
rtl/common/lup_ram_sp.sv
rtl/units/lup_ipu_pkg.sv
rtl/units/lup_ipu_lane.sv
rtl/units/lup_ipu_store.sv
rtl/units/lup_ipu_ctrl.sv
rtl/units/lup_ipu.sv
syn/lup_ipu_l16.sv
