-f dv/unit/rd_dma/test_l16.f
-f dv/formal/lup_rd_dma_props.f
