# Hold repair after the clock tree, past the flow's cap of 20% more buffers.
# The platform bars the HB hold buffers with its other small cells, so they
# are allowed here alone: one gives the delay of several BUFx2.
unset_dont_use [get_lib_cells */HB*_ASAP7_75t_*]
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
set_dont_use $::env(DONT_USE_CELLS)
