-f dv/unit/lane_feeder/test.f
dv/formal/lup_reset_props.sv
dv/formal/lup_stream_props.sv
dv/formal/lup_bpu_busy_props.sv
dv/formal/lup_lane_feeder_hseq_props.sv
dv/formal/lup_lane_feeder_hseq_bind.sv
