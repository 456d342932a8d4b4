-f dv/unit/wr_dma/test.f
dv/formal/lup_wr_dma_props.sv
dv/formal/lup_wr_dma_bind.sv
