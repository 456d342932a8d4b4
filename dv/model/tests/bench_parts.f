-f dv/model/model.f
dv/tb/lup_tb_pkg.sv
dv/tb/lup_sb_pkg.sv
dv/model/tests/lup_bench_parts_tb.sv
