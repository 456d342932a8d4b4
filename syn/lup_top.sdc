# the whole block, either build, 450 MHz (library time unit ps)
set clock_period 2220

# port budgets as shares of the period
set input_max_fraction 0.2
set input_min_fraction 0.02
set output_max_fraction 0.2
set output_hold_fraction 0.02

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

set non_clock_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]

# inputs come from registers of the neighbouring blocks
set_input_delay -max [expr {$clock_period * $input_max_fraction}] -clock clk $non_clock_inputs
set_input_delay -min [expr {$clock_period * $input_min_fraction}] -clock clk $non_clock_inputs

# outputs go to registers of the neighbouring blocks; the negative minimum is their hold time
set_output_delay -max [expr {$clock_period * $output_max_fraction}] -clock clk [all_outputs]
set_output_delay -min [expr {-$clock_period * $output_hold_fraction}] -clock clk [all_outputs]

# The reset port only clears the reset synchronizer, asynchronously, and its
# release is retimed there by two registers, so no timing holds from the port.
set_false_path -from [get_ports rst_ni]

# Synthesis leaves the buffers of a high-fanout net to layout unless a limit
# asks for them, and then times the bare net. The limit has it build them,
# so that the netlist's own timing holds what layout would build.
set_max_fanout 16 [current_design]
