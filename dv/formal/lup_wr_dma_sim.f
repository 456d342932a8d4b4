-f dv/unit/wr_dma/test.f
dv/formal/lup_reset_props.sv
dv/formal/lup_track_props.sv
dv/formal/lup_wr_dma_props.sv
dv/formal/lup_wr_dma_bind.sv
