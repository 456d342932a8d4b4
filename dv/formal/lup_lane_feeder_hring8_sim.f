-f dv/unit/lane_feeder/test.f
dv/formal/lup_reset_props.sv
dv/formal/lup_track_props.sv
dv/formal/lup_lane_feeder_hring_props.sv
dv/formal/lup_lane_feeder_hring_bind.sv
