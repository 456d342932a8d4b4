[tasks]
order
credit
order16
credit16
data
data16
cover

[options]
order: mode prove
order: depth 2
credit: mode prove
credit: depth 1
order16: mode prove
order16: depth 2
credit16: mode prove
credit16: depth 1
data: mode prove
data: depth 2
data16: mode prove
data16: depth 2
cover: mode cover
cover: depth 16

[engines]
order: smtbmc bitwuzla
credit: smtbmc yices
order16: smtbmc bitwuzla
credit16: smtbmc yices
data: smtbmc yices
data16: smtbmc yices
cover: smtbmc boolector

[script]
order: read_slang -D FORMAL -D PROVE_ORDER --top lup_llr_queue lup_pkg.sv lup_fifo.sv fakeram7_64x256.sv fakeram7_256x256.sv lup_ram_sp.sv lup_llr_queue.sv lup_reset_props.sv lup_track_props.sv lup_llr_queue_props.sv lup_llr_queue_bind.sv
credit: read_slang -D FORMAL -D PROVE_CREDIT --top lup_llr_queue lup_pkg.sv lup_fifo.sv fakeram7_64x256.sv fakeram7_256x256.sv lup_ram_sp.sv lup_llr_queue.sv lup_reset_props.sv lup_track_props.sv lup_llr_queue_props.sv lup_llr_queue_bind.sv
credit16: read_slang -D FORMAL -D LUP_USERS=16 -D LUP_WR_DATA_WIDTH=512 -D PROVE_CREDIT -G Cfg=lup_pkg::CfgL16 --top lup_llr_queue lup_pkg.sv lup_fifo.sv fakeram7_64x256.sv fakeram7_256x256.sv lup_ram_sp.sv lup_llr_queue.sv lup_reset_props.sv lup_track_props.sv lup_llr_queue_props.sv lup_llr_queue_bind.sv
order16: read_slang -D FORMAL -D LUP_USERS=16 -D LUP_WR_DATA_WIDTH=512 -D PROVE_ORDER -G Cfg=lup_pkg::CfgL16 --top lup_llr_queue lup_pkg.sv lup_fifo.sv fakeram7_64x256.sv fakeram7_256x256.sv lup_ram_sp.sv lup_llr_queue.sv lup_reset_props.sv lup_track_props.sv lup_llr_queue_props.sv lup_llr_queue_bind.sv
data: read_slang -D FORMAL -D PROVE_ORDER -D PROVE_CREDIT -D PROVE_DATA --top lup_llr_queue_formal lup_pkg.sv lup_fifo.sv fakeram7_64x256.sv fakeram7_256x256.sv lup_ram_sp.sv lup_llr_queue.sv lup_reset_props.sv lup_track_props.sv lup_llr_queue_props.sv lup_llr_queue_bind.sv lup_llr_queue_formal.sv
data16: read_slang -D FORMAL -D LUP_USERS=16 -D LUP_WR_DATA_WIDTH=512 -D PROVE_ORDER -D PROVE_CREDIT -D PROVE_DATA --top lup_llr_queue_formal lup_pkg.sv lup_fifo.sv fakeram7_64x256.sv fakeram7_256x256.sv lup_ram_sp.sv lup_llr_queue.sv lup_reset_props.sv lup_track_props.sv lup_llr_queue_props.sv lup_llr_queue_bind.sv lup_llr_queue_formal.sv
cover: read_slang -D FORMAL --top lup_llr_queue_formal lup_pkg.sv lup_fifo.sv fakeram7_64x256.sv fakeram7_256x256.sv lup_ram_sp.sv lup_llr_queue.sv lup_reset_props.sv lup_track_props.sv lup_llr_queue_props.sv lup_llr_queue_bind.sv lup_llr_queue_formal.sv
order: prep -top lup_llr_queue
credit: prep -top lup_llr_queue
credit16: prep -top lup_llr_queue
order16: prep -top lup_llr_queue
data: prep -top lup_llr_queue_formal
data16: prep -top lup_llr_queue_formal
cover: prep -top lup_llr_queue_formal
flatten
order: delete -port lup_llr_queue/o:*
credit: delete -port lup_llr_queue/o:*
credit16: delete -port lup_llr_queue/o:*
order16: delete -port lup_llr_queue/o:*
opt_clean
memory_map
opt -fast -keepdc

[files]
build/formal/src/lup_pkg.sv
build/formal/src/lup_fifo.sv
build/formal/src/fakeram7_64x256.sv
build/formal/src/fakeram7_256x256.sv
build/formal/src/lup_ram_sp.sv
build/formal/src/lup_llr_queue.sv
dv/formal/lup_reset_props.sv
dv/formal/lup_track_props.sv
dv/formal/lup_llr_queue_props.sv
dv/formal/lup_llr_queue_bind.sv
dv/formal/lup_llr_queue_formal.sv
