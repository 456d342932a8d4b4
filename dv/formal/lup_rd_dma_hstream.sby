[tasks]
order
walk
layout
credit
cover
order8
walk8
layout8
credit8
cover8

[options]
order: mode prove
order: depth 2
walk: mode prove
walk: depth 1
layout: mode prove
layout: depth 1
credit: mode prove
credit: depth 1
cover: mode cover
cover: depth 12
order8: mode prove
order8: depth 2
walk8: mode prove
walk8: depth 1
layout8: mode prove
layout8: depth 1
credit8: mode prove
credit8: depth 1
cover8: mode cover
cover8: depth 12

[engines]
order: smtbmc yices
walk: smtbmc yices
layout: smtbmc yices
credit: smtbmc yices
cover: smtbmc boolector
order8: smtbmc yices
walk8: smtbmc yices
layout8: smtbmc yices
credit8: smtbmc yices
cover8: smtbmc boolector

[script]
order: read_slang -D FORMAL -D LUP_USERS=16 -D LUP_WR_DATA_WIDTH=512 -D PROVE_ORDER --top lup_rd_dma_hstream lup_pkg.sv lup_skid.sv lup_fifo.sv lup_rd_dma_credit.sv lup_rd_dma_hwalk.sv lup_rd_dma_split.sv lup_rd_dma_hstream.sv lup_reset_props.sv lup_track_props.sv lup_rd_dma_job_props.sv lup_rd_dma_order_props.sv lup_rd_dma_hstream_props.sv lup_rd_dma_hstream_bind.sv
walk: read_slang -D FORMAL -D LUP_USERS=16 -D LUP_WR_DATA_WIDTH=512 -D PROVE_WALK --top lup_rd_dma_hstream lup_pkg.sv lup_skid.sv lup_fifo.sv lup_rd_dma_credit.sv lup_rd_dma_hwalk.sv lup_rd_dma_split.sv lup_rd_dma_hstream.sv lup_reset_props.sv lup_track_props.sv lup_rd_dma_job_props.sv lup_rd_dma_order_props.sv lup_rd_dma_hstream_props.sv lup_rd_dma_hstream_bind.sv
layout: read_slang -D FORMAL -D LUP_USERS=16 -D LUP_WR_DATA_WIDTH=512 -D PROVE_LAYOUT --top lup_rd_dma_hstream lup_pkg.sv lup_skid.sv lup_fifo.sv lup_rd_dma_credit.sv lup_rd_dma_hwalk.sv lup_rd_dma_split.sv lup_rd_dma_hstream.sv lup_reset_props.sv lup_track_props.sv lup_rd_dma_job_props.sv lup_rd_dma_order_props.sv lup_rd_dma_hstream_props.sv lup_rd_dma_hstream_bind.sv
credit: read_slang -D FORMAL -D LUP_USERS=16 -D LUP_WR_DATA_WIDTH=512 -D PROVE_CREDIT --top lup_rd_dma_hstream lup_pkg.sv lup_skid.sv lup_fifo.sv lup_rd_dma_credit.sv lup_rd_dma_hwalk.sv lup_rd_dma_split.sv lup_rd_dma_hstream.sv lup_reset_props.sv lup_track_props.sv lup_rd_dma_job_props.sv lup_rd_dma_order_props.sv lup_rd_dma_hstream_props.sv lup_rd_dma_hstream_bind.sv
cover: read_slang -D FORMAL -D LUP_USERS=16 -D LUP_WR_DATA_WIDTH=512 --top lup_rd_dma_hstream lup_pkg.sv lup_skid.sv lup_fifo.sv lup_rd_dma_credit.sv lup_rd_dma_hwalk.sv lup_rd_dma_split.sv lup_rd_dma_hstream.sv lup_reset_props.sv lup_track_props.sv lup_rd_dma_job_props.sv lup_rd_dma_order_props.sv lup_rd_dma_hstream_props.sv lup_rd_dma_hstream_bind.sv
order8: read_slang -D FORMAL -D PROVE_ORDER -G PairedBasepoints=1 --top lup_rd_dma_hstream lup_pkg.sv lup_skid.sv lup_fifo.sv lup_rd_dma_credit.sv lup_rd_dma_hwalk.sv lup_rd_dma_split.sv lup_rd_dma_hstream.sv lup_reset_props.sv lup_track_props.sv lup_rd_dma_job_props.sv lup_rd_dma_order_props.sv lup_rd_dma_hstream_props.sv lup_rd_dma_hstream_bind.sv
walk8: read_slang -D FORMAL -D PROVE_WALK -G PairedBasepoints=1 --top lup_rd_dma_hstream lup_pkg.sv lup_skid.sv lup_fifo.sv lup_rd_dma_credit.sv lup_rd_dma_hwalk.sv lup_rd_dma_split.sv lup_rd_dma_hstream.sv lup_reset_props.sv lup_track_props.sv lup_rd_dma_job_props.sv lup_rd_dma_order_props.sv lup_rd_dma_hstream_props.sv lup_rd_dma_hstream_bind.sv
layout8: read_slang -D FORMAL -D PROVE_LAYOUT -G PairedBasepoints=1 --top lup_rd_dma_hstream lup_pkg.sv lup_skid.sv lup_fifo.sv lup_rd_dma_credit.sv lup_rd_dma_hwalk.sv lup_rd_dma_split.sv lup_rd_dma_hstream.sv lup_reset_props.sv lup_track_props.sv lup_rd_dma_job_props.sv lup_rd_dma_order_props.sv lup_rd_dma_hstream_props.sv lup_rd_dma_hstream_bind.sv
credit8: read_slang -D FORMAL -D PROVE_CREDIT -G PairedBasepoints=1 --top lup_rd_dma_hstream lup_pkg.sv lup_skid.sv lup_fifo.sv lup_rd_dma_credit.sv lup_rd_dma_hwalk.sv lup_rd_dma_split.sv lup_rd_dma_hstream.sv lup_reset_props.sv lup_track_props.sv lup_rd_dma_job_props.sv lup_rd_dma_order_props.sv lup_rd_dma_hstream_props.sv lup_rd_dma_hstream_bind.sv
cover8: read_slang -D FORMAL -G PairedBasepoints=1 --top lup_rd_dma_hstream lup_pkg.sv lup_skid.sv lup_fifo.sv lup_rd_dma_credit.sv lup_rd_dma_hwalk.sv lup_rd_dma_split.sv lup_rd_dma_hstream.sv lup_reset_props.sv lup_track_props.sv lup_rd_dma_job_props.sv lup_rd_dma_order_props.sv lup_rd_dma_hstream_props.sv lup_rd_dma_hstream_bind.sv
prep -top lup_rd_dma_hstream
flatten
delete -port lup_rd_dma_hstream/o:*
opt_clean
memory_map
opt -fast -keepdc

[files]
build/formal/src/lup_pkg.sv
build/formal/src/lup_skid.sv
build/formal/src/lup_fifo.sv
build/formal/src/lup_rd_dma_credit.sv
build/formal/src/lup_rd_dma_hwalk.sv
build/formal/src/lup_rd_dma_split.sv
build/formal/src/lup_rd_dma_hstream.sv
dv/formal/lup_reset_props.sv
dv/formal/lup_track_props.sv
dv/formal/lup_rd_dma_job_props.sv
dv/formal/lup_rd_dma_order_props.sv
dv/formal/lup_rd_dma_hstream_props.sv
dv/formal/lup_rd_dma_hstream_bind.sv
