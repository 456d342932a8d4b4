[tasks]
counts
route
order
length
cover

[options]
counts: mode prove
counts: depth 1
route: mode prove
route: depth 1
order: mode prove
order: depth 1
length: mode prove
length: depth 1
cover: mode cover
cover: depth 16

[engines]
counts: smtbmc yices
route: smtbmc yices
order: smtbmc yices
length: smtbmc yices
cover: smtbmc boolector

[script]
counts: read_slang -D FORMAL -G Outstanding=32 --top lup_wr_dma_formal lup_pkg.sv lup_skid.sv lup_fifo.sv lup_wr_dma_offset.sv lup_wr_dma_pack.sv lup_wr_dma.sv lup_reset_props.sv lup_track_props.sv lup_wr_dma_props.sv lup_wr_dma_bind.sv lup_wr_dma_formal.sv
route: read_slang -D FORMAL -D PROVE_ROUTE -G Outstanding=32 --top lup_wr_dma_formal lup_pkg.sv lup_skid.sv lup_fifo.sv lup_wr_dma_offset.sv lup_wr_dma_pack.sv lup_wr_dma.sv lup_reset_props.sv lup_track_props.sv lup_wr_dma_props.sv lup_wr_dma_bind.sv lup_wr_dma_formal.sv
order: read_slang -D FORMAL -D PROVE_ORDER -G Outstanding=32 --top lup_wr_dma_formal lup_pkg.sv lup_skid.sv lup_fifo.sv lup_wr_dma_offset.sv lup_wr_dma_pack.sv lup_wr_dma.sv lup_reset_props.sv lup_track_props.sv lup_wr_dma_props.sv lup_wr_dma_bind.sv lup_wr_dma_formal.sv
length: read_slang -D FORMAL -D PROVE_LENGTH -G Outstanding=32 --top lup_wr_dma_formal lup_pkg.sv lup_skid.sv lup_fifo.sv lup_wr_dma_offset.sv lup_wr_dma_pack.sv lup_wr_dma.sv lup_reset_props.sv lup_track_props.sv lup_wr_dma_props.sv lup_wr_dma_bind.sv lup_wr_dma_formal.sv
cover: read_slang -D FORMAL -G Outstanding=4 --top lup_wr_dma_formal lup_pkg.sv lup_skid.sv lup_fifo.sv lup_wr_dma_offset.sv lup_wr_dma_pack.sv lup_wr_dma.sv lup_reset_props.sv lup_track_props.sv lup_wr_dma_props.sv lup_wr_dma_bind.sv lup_wr_dma_formal.sv
prep -top lup_wr_dma_formal
flatten
# address arithmetic is free: the properties hold for any chunk address
cutpoint lup_wr_dma_formal/w:u_dma.in_offset lup_wr_dma_formal/w:u_dma.addr_sum
opt_clean
memory_map
opt -fast -keepdc

[files]
build/formal/src/lup_pkg.sv
build/formal/src/lup_skid.sv
build/formal/src/lup_fifo.sv
build/formal/src/lup_wr_dma_offset.sv
build/formal/src/lup_wr_dma_pack.sv
build/formal/src/lup_wr_dma.sv
dv/formal/lup_reset_props.sv
dv/formal/lup_track_props.sv
dv/formal/lup_wr_dma_props.sv
dv/formal/lup_wr_dma_bind.sv
dv/formal/lup_wr_dma_formal.sv
