[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 8

[engines]
prove: smtbmc yices
cover: smtbmc boolector

[script]
read_slang -D FORMAL --keep-hierarchy --top lup_rd_dma lup_pkg.sv lup_skid.sv lup_fifo.sv lup_rd_dma_credit.sv lup_rd_dma_walk.sv lup_rd_dma_hwalk.sv lup_rd_dma_split.sv lup_rd_dma_hstream.sv lup_rd_dma.sv lup_reset_props.sv lup_rd_dma_job_props.sv lup_rd_dma_walk_props.sv lup_rd_dma_walk_bind.sv
# the walker of the read DMA alone, with every input free
prep -top lup_rd_dma_walk$lup_rd_dma.u_walk
rename -top lup_rd_dma_walk
flatten
delete -port lup_rd_dma_walk/o:*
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
dv/formal/lup_rd_dma_job_props.sv
dv/formal/lup_rd_dma_walk_props.sv
dv/formal/lup_rd_dma_walk_bind.sv
