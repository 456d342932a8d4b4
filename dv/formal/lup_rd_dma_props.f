dv/formal/lup_reset_props.sv
dv/formal/lup_stream_props.sv
dv/formal/lup_track_props.sv
dv/formal/lup_rd_dma_job_props.sv
dv/formal/lup_rd_dma_order_props.sv
dv/formal/lup_rd_dma_props.sv
dv/formal/lup_rd_dma_bind.sv
dv/formal/lup_rd_dma_walk_props.sv
dv/formal/lup_rd_dma_walk_bind.sv
dv/formal/lup_rd_dma_hstream_props.sv
dv/formal/lup_rd_dma_hstream_bind.sv
