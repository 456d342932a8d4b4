[tasks]
depth4 prove_task
depth3 prove_task
cover4

[options]
prove_task: mode prove
cover4: mode cover
cover4: depth 20

[engines]
prove_task: abc pdr
cover4: smtbmc boolector

[script]
depth4: read_slang -D FORMAL -G Depth=4 -G Width=4 --top lup_fifo_props lup_fifo.sv lup_fifo_props.sv
depth3: read_slang -D FORMAL -G Depth=3 -G Width=3 --top lup_fifo_props lup_fifo.sv lup_fifo_props.sv
cover4: read_slang -D FORMAL -G Depth=4 -G Width=4 --top lup_fifo_props lup_fifo.sv lup_fifo_props.sv
prep -top lup_fifo_props
memory_map
opt -fast -keepdc

[files]
build/formal/src/lup_fifo.sv
dv/formal/lup_fifo_props.sv
