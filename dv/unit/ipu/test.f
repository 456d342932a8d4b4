+incdir+dv/unit/common
rtl/lup_pkg.sv
rtl/common/macros/fakeram7_64x256.sv
rtl/common/lup_ram_sp.sv
rtl/units/lup_ipu_pkg.sv
rtl/units/lup_ipu_lane.sv
rtl/units/lup_ipu_store.sv
rtl/units/lup_ipu_ctrl.sv
rtl/units/lup_ipu.sv
dv/tb/lup_dv_pkg.sv
dv/model/lup_model_pkg.sv
dv/unit/ipu/tb.sv
