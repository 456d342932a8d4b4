[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc yices
cover: smtbmc boolector

[script]
read_slang -D FORMAL --top lup_lane_feeder_seq lup_pkg.sv lup_fifo.sv lup_lane_feeder_occupancy.sv lup_lane_feeder_seq.sv lup_reset_props.sv lup_stream_props.sv lup_lane_feeder_props.sv lup_lane_feeder_bind.sv
prep -top lup_lane_feeder_seq
flatten
delete -port lup_lane_feeder_seq/o:*
opt_clean
memory_map
opt -fast -keepdc

[files]
build/formal/src/lup_pkg.sv
build/formal/src/lup_fifo.sv
build/formal/src/lup_lane_feeder_occupancy.sv
build/formal/src/lup_lane_feeder_seq.sv
dv/formal/lup_reset_props.sv
dv/formal/lup_stream_props.sv
dv/formal/lup_lane_feeder_props.sv
dv/formal/lup_lane_feeder_bind.sv
