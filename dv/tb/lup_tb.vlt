`verilator_config

// bench packages hold several classes each
lint_off -rule DECLFILENAME -file "*dv/tb/*"

// class members and wide task arguments are read in part
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/*"

// the memory model updates its queues in the clocked process
lint_off -rule BLKSEQ -file "*dv/tb/lup_axi_mem.sv"

// the bench resets the memory model together with the block
lint_off -rule SYNCASYNCNET -file "*dv/tb/tb*.sv"

// package constants serve some of the bench tops only
lint_off -rule UNUSEDPARAM -file "*dv/tb/*_pkg.sv"
