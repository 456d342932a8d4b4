[tasks]
own
own16
segment
segment16
cover

[options]
own: mode prove
own16: mode prove
segment: mode prove
segment16: mode prove
cover: mode cover
cover: depth 8

[engines]
own: abc pdr
own16: abc pdr
segment: abc pdr
segment16: abc pdr
cover: smtbmc boolector

[script]
own: read_slang -D FORMAL --top lup_ipu lup_pkg.sv fakeram7_64x256.sv lup_ram_sp.sv lup_ipu_pkg.sv lup_ipu_lane.sv lup_ipu_store.sv lup_ipu_ctrl.sv lup_ipu.sv lup_reset_props.sv lup_bpu_build_props.sv lup_ipu_props.sv lup_ipu_bind.sv
own16: read_slang -D FORMAL -D LUP_USERS=16 -D LUP_WR_DATA_WIDTH=512 --top lup_ipu lup_pkg.sv fakeram7_64x256.sv lup_ram_sp.sv lup_ipu_pkg.sv lup_ipu_lane.sv lup_ipu_store.sv lup_ipu_ctrl.sv lup_ipu.sv lup_reset_props.sv lup_bpu_build_props.sv lup_ipu_props.sv lup_ipu_bind.sv
segment: read_slang -D FORMAL -D PROVE_SEGMENT --top lup_ipu lup_pkg.sv fakeram7_64x256.sv lup_ram_sp.sv lup_ipu_pkg.sv lup_ipu_lane.sv lup_ipu_store.sv lup_ipu_ctrl.sv lup_ipu.sv lup_reset_props.sv lup_bpu_build_props.sv lup_ipu_props.sv lup_ipu_bind.sv
segment16: read_slang -D FORMAL -D PROVE_SEGMENT -D LUP_USERS=16 -D LUP_WR_DATA_WIDTH=512 --top lup_ipu lup_pkg.sv fakeram7_64x256.sv lup_ram_sp.sv lup_ipu_pkg.sv lup_ipu_lane.sv lup_ipu_store.sv lup_ipu_ctrl.sv lup_ipu.sv lup_reset_props.sv lup_bpu_build_props.sv lup_ipu_props.sv lup_ipu_bind.sv
cover: read_slang -D FORMAL --top lup_ipu lup_pkg.sv fakeram7_64x256.sv lup_ram_sp.sv lup_ipu_pkg.sv lup_ipu_lane.sv lup_ipu_store.sv lup_ipu_ctrl.sv lup_ipu.sv lup_reset_props.sv lup_bpu_build_props.sv lup_ipu_props.sv lup_ipu_bind.sv
prep -top lup_ipu
flatten
delete -port lup_ipu/o:*
opt_clean
memory_map
opt -fast -keepdc

[files]
build/formal/src/lup_pkg.sv
build/formal/src/fakeram7_64x256.sv
build/formal/src/lup_ram_sp.sv
build/formal/src/lup_ipu_pkg.sv
build/formal/src/lup_ipu_lane.sv
build/formal/src/lup_ipu_store.sv
build/formal/src/lup_ipu_ctrl.sv
build/formal/src/lup_ipu.sv
dv/formal/lup_reset_props.sv
dv/formal/lup_bpu_build_props.sv
dv/formal/lup_ipu_props.sv
dv/formal/lup_ipu_bind.sv
