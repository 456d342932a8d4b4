-f dv/unit/rd_dma/unit.f
dv/unit/rd_dma/tb.sv
