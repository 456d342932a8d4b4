-f dv/unit/rd_dma/test.f
dv/formal/lup_rd_dma_order_props.sv
dv/formal/lup_rd_dma_props.sv
dv/formal/lup_rd_dma_bind.sv
dv/formal/lup_rd_dma_hlayout_props.sv
dv/formal/lup_rd_dma_hlayout_bind.sv
