[tasks]
counts4 prove_task
route4 induct_task
order4 bmc_task
length4 bmc_task
cover

[options]
prove_task: mode prove
induct_task: mode prove
route4: depth 8
bmc_task: mode bmc
order4: depth 20
length4: depth 12
cover: mode cover
cover: depth 16

[engines]
prove_task: abc pdr
induct_task: smtbmc yices
bmc_task: abc bmc3
cover: smtbmc boolector

[script]
counts4: read_slang -D FORMAL -D PROVE_COUNTS -G Outstanding=4 --top lup_wr_dma_formal lup_pkg.sv lup_skid.sv lup_fifo.sv lup_wr_dma_offset.sv lup_wr_dma_pack.sv lup_wr_dma.sv lup_reset_props.sv lup_track_props.sv lup_wr_dma_props.sv lup_wr_dma_bind.sv lup_wr_dma_formal.sv
order4: read_slang -D FORMAL -D PROVE_ORDER -G Outstanding=4 --top lup_wr_dma_formal lup_pkg.sv lup_skid.sv lup_fifo.sv lup_wr_dma_offset.sv lup_wr_dma_pack.sv lup_wr_dma.sv lup_reset_props.sv lup_track_props.sv lup_wr_dma_props.sv lup_wr_dma_bind.sv lup_wr_dma_formal.sv
length4: read_slang -D FORMAL -D PROVE_LENGTH -G Outstanding=4 --top lup_wr_dma_formal lup_pkg.sv lup_skid.sv lup_fifo.sv lup_wr_dma_offset.sv lup_wr_dma_pack.sv lup_wr_dma.sv lup_reset_props.sv lup_track_props.sv lup_wr_dma_props.sv lup_wr_dma_bind.sv lup_wr_dma_formal.sv
route4: read_slang -D FORMAL -D PROVE_ROUTE -G Outstanding=4 --top lup_wr_dma_formal lup_pkg.sv lup_skid.sv lup_fifo.sv lup_wr_dma_offset.sv lup_wr_dma_pack.sv lup_wr_dma.sv lup_reset_props.sv lup_track_props.sv lup_wr_dma_props.sv lup_wr_dma_bind.sv lup_wr_dma_formal.sv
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
