-f dv/unit/rd_dma/test.f
-f dv/formal/lup_rd_dma_props.f
