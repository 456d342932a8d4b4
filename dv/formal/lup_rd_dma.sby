[tasks]
order
limit
staging
credit
ywalk
cover

[options]
order: mode prove
order: depth 2
limit: mode prove
limit: depth 2
staging: mode prove
staging: depth 2
credit: mode prove
credit: depth 1
ywalk: mode prove
ywalk: depth 1
cover: mode cover
cover: depth 12

[engines]
order: smtbmc yices
limit: smtbmc bitwuzla
staging: smtbmc bitwuzla
credit: smtbmc yices
ywalk: smtbmc yices
cover: smtbmc boolector

[script]
order: read_slang -D FORMAL -D PROVE_ORDER --top lup_rd_dma lup_pkg.sv lup_skid.sv lup_fifo.sv lup_rd_dma_credit.sv lup_rd_dma_walk.sv lup_rd_dma_hwalk.sv lup_rd_dma_split.sv lup_rd_dma_hstream.sv lup_rd_dma.sv lup_reset_props.sv lup_stream_props.sv lup_track_props.sv lup_rd_dma_job_props.sv lup_rd_dma_order_props.sv lup_rd_dma_props.sv lup_rd_dma_bind.sv
limit: read_slang -D FORMAL -D PROVE_LIMIT --top lup_rd_dma lup_pkg.sv lup_skid.sv lup_fifo.sv lup_rd_dma_credit.sv lup_rd_dma_walk.sv lup_rd_dma_hwalk.sv lup_rd_dma_split.sv lup_rd_dma_hstream.sv lup_rd_dma.sv lup_reset_props.sv lup_stream_props.sv lup_track_props.sv lup_rd_dma_job_props.sv lup_rd_dma_order_props.sv lup_rd_dma_props.sv lup_rd_dma_bind.sv
staging: read_slang -D FORMAL -D PROVE_STAGING --top lup_rd_dma lup_pkg.sv lup_skid.sv lup_fifo.sv lup_rd_dma_credit.sv lup_rd_dma_walk.sv lup_rd_dma_hwalk.sv lup_rd_dma_split.sv lup_rd_dma_hstream.sv lup_rd_dma.sv lup_reset_props.sv lup_stream_props.sv lup_track_props.sv lup_rd_dma_job_props.sv lup_rd_dma_order_props.sv lup_rd_dma_props.sv lup_rd_dma_bind.sv
credit: read_slang -D FORMAL -D PROVE_CREDIT --top lup_rd_dma lup_pkg.sv lup_skid.sv lup_fifo.sv lup_rd_dma_credit.sv lup_rd_dma_walk.sv lup_rd_dma_hwalk.sv lup_rd_dma_split.sv lup_rd_dma_hstream.sv lup_rd_dma.sv lup_reset_props.sv lup_stream_props.sv lup_track_props.sv lup_rd_dma_job_props.sv lup_rd_dma_order_props.sv lup_rd_dma_props.sv lup_rd_dma_bind.sv
ywalk: read_slang -D FORMAL -D PROVE_YWALK --top lup_rd_dma lup_pkg.sv lup_skid.sv lup_fifo.sv lup_rd_dma_credit.sv lup_rd_dma_walk.sv lup_rd_dma_hwalk.sv lup_rd_dma_split.sv lup_rd_dma_hstream.sv lup_rd_dma.sv lup_reset_props.sv lup_rd_dma_job_props.sv lup_rd_dma_walk_props.sv lup_rd_dma_walk_bind.sv
cover: read_slang -D FORMAL --top lup_rd_dma lup_pkg.sv lup_skid.sv lup_fifo.sv lup_rd_dma_credit.sv lup_rd_dma_walk.sv lup_rd_dma_hwalk.sv lup_rd_dma_split.sv lup_rd_dma_hstream.sv lup_rd_dma.sv lup_reset_props.sv lup_stream_props.sv lup_track_props.sv lup_rd_dma_job_props.sv lup_rd_dma_order_props.sv lup_rd_dma_props.sv lup_rd_dma_bind.sv lup_rd_dma_walk_props.sv lup_rd_dma_walk_bind.sv lup_rd_dma_hstream_props.sv lup_rd_dma_hstream_bind.sv
prep -top lup_rd_dma
flatten
delete -port lup_rd_dma/o:*
opt_clean
memory_map
opt -fast -keepdc

[files]
build/formal/src/lup_pkg.sv
build/formal/src/lup_skid.sv
build/formal/src/lup_fifo.sv
build/formal/src/lup_rd_dma_credit.sv
build/formal/src/lup_rd_dma_walk.sv
build/formal/src/lup_rd_dma_hwalk.sv
build/formal/src/lup_rd_dma_split.sv
build/formal/src/lup_rd_dma_hstream.sv
build/formal/src/lup_rd_dma.sv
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
