`verilator_config

// Assertions disable on the reset with `disable iff (!rst_ni)`, which Verilator
// counts as a synchronous use of the asynchronous reset. Only the reset nets
// are waived (the reset ports and the synchronizer flops that drive them), so
// a mix of reset styles on any other net is still reported.
lint_off -rule SYNCASYNCNET -file "*" -match "*: 'rst_n*'"
lint_off -rule SYNCASYNCNET -file "*" -match "*u_rst_sync.sync_q'"

// Each build elaborates one of the three configurations, so the others are
// unused there.
lint_off -rule UNUSEDPARAM -file "*rtl/lup_pkg.sv" -match "*: 'Cfg*'"

// The response codes are part of the shared AXI definitions that the
// testbenches use. The RTL tests only bit 1 of a response.
lint_off -rule UNUSEDPARAM -file "*rtl/lup_pkg.sv" -match "*: 'AxiRespOkay'"
lint_off -rule UNUSEDPARAM -file "*rtl/lup_pkg.sv" -match "*: 'AxiRespSlverr'"

// A delay of depth 0 is a wire, which leaves its clock and reset unused.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/lup_delay.sv" -match "*: 'clk_i'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/lup_delay.sv" -match "*: 'rst_ni'"

// The soft-input terms of the 16-layer build are over 8,192 bits wide, and a
// '0 that clears them is reported as a long replication.
lint_off -rule WIDTHCONCAT -file "*rtl/*" -match "*Replication of more that*"

// A RAM small enough for flops has no macro to reset, which leaves its reset
// unused.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/lup_ram_sp.sv" -match "*: 'rst_ni'"

// The soft mapper's widths are used by a unit that no build instantiates yet.
lint_off -rule UNUSEDPARAM -file "*rtl/lup_pkg.sv" -match "*: 'SymbolBits'"
lint_off -rule UNUSEDPARAM -file "*rtl/lup_pkg.sv" -match "*: 'SoftVarWidth'"
