[tasks]
prove : proof users16
cover : reach users16
prove8 : proof users8
cover8 : reach users8

[options]
proof: mode prove
proof: depth 2
reach: mode cover
reach: depth 12

[engines]
proof: smtbmc bitwuzla
reach: smtbmc boolector

[script]
users16: read_slang -D FORMAL -D LUP_USERS=16 -D LUP_WR_DATA_WIDTH=512 --top lup_lane_feeder_hseq lup_pkg.sv lup_fifo.sv lup_lane_feeder_occupancy.sv lup_lane_feeder_hseq.sv lup_reset_props.sv lup_track_props.sv lup_lane_feeder_hring_props.sv lup_lane_feeder_hring_bind.sv
users8: read_slang -D FORMAL --top lup_lane_feeder_hseq -G LanePath=1 lup_pkg.sv lup_fifo.sv lup_lane_feeder_occupancy.sv lup_lane_feeder_hseq.sv lup_reset_props.sv lup_track_props.sv lup_lane_feeder_hring_props.sv lup_lane_feeder_hring_bind.sv
prep -top lup_lane_feeder_hseq
flatten
delete -port lup_lane_feeder_hseq/o:*
opt_clean
memory_map
opt -fast -keepdc

[files]
build/formal/src/lup_pkg.sv
build/formal/src/lup_fifo.sv
build/formal/src/lup_lane_feeder_occupancy.sv
build/formal/src/lup_lane_feeder_hseq.sv
dv/formal/lup_reset_props.sv
dv/formal/lup_track_props.sv
dv/formal/lup_lane_feeder_hring_props.sv
dv/formal/lup_lane_feeder_hring_bind.sv
