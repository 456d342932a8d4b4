-f dv/unit/job_engine/test.f
dv/unit/job_engine/tb_nosoft.sv
