-f dv/unit/llr/test_l16.f
dv/formal/lup_reset_props.sv
dv/formal/lup_track_props.sv
dv/formal/lup_llr_queue_props.sv
dv/formal/lup_llr_queue_bind.sv
