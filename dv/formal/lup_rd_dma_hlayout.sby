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
read_slang -D FORMAL --top lup_rd_dma_walk_formal lup_pkg.sv lup_rd_dma_credit.sv lup_rd_dma_walk.sv lup_rd_dma_hlayout_props.sv lup_rd_dma_hlayout_bind.sv lup_rd_dma_walk_formal.sv
prep -top lup_rd_dma_walk_formal
flatten
opt_clean
memory_map
opt -fast -keepdc

[files]
build/formal/src/lup_pkg.sv
build/formal/src/lup_rd_dma_credit.sv
build/formal/src/lup_rd_dma_walk.sv
dv/formal/lup_rd_dma_hlayout_props.sv
dv/formal/lup_rd_dma_hlayout_bind.sv
dv/formal/lup_rd_dma_walk_formal.sv
