-f dv/unit/bpu/unit.f
dv/unit/bpu/tb.sv
