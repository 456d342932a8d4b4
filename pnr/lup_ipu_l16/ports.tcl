# Port buffering left one output net unbuffered, and its long wire to the pin
# timed far apart on the placement estimate and the routed layout, so that
# hold repair missed it. A slew limit on every output has repair_design buffer
# such a net before the clock tree and hold repair. Set in the floorplan, the
# limit is written with the constraints that every later step reads.
set_max_transition 100 [all_outputs]
