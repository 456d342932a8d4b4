-f dv/unit/lane_feeder/unit.f
dv/unit/lane_feeder/tb.sv
