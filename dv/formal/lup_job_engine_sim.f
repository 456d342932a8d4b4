-f dv/unit/job_engine/test.f
dv/formal/lup_reset_props.sv
dv/formal/lup_track_props.sv
dv/formal/lup_job_engine_props.sv
dv/formal/lup_job_engine_bind.sv
