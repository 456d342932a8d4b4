`verilator_config

// the self-test uses only the bus types of the package
lint_off -rule UNUSEDPARAM -file "*rtl/lup_pkg.sv"
