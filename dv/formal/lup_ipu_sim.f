-f rtl/lup_sim_macros.f
rtl/lup_pkg.sv
rtl/common/lup_ram_sp.sv
rtl/units/lup_ipu_pkg.sv
rtl/units/lup_ipu_lane.sv
rtl/units/lup_ipu_store.sv
rtl/units/lup_ipu_ctrl.sv
rtl/units/lup_ipu.sv
dv/formal/lup_reset_props.sv
dv/formal/lup_bpu_build_props.sv
dv/formal/lup_ipu_props.sv
dv/formal/lup_ipu_bind.sv
dv/formal/lup_ipu_sim_tb.sv
