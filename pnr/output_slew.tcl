# The slew limit has repair_design buffer every long output net before the
# clock tree and hold repair. An unbuffered one timed far apart on the
# placement estimate and the routed layout, and hold repair missed it. Set in
# the floorplan, the limit is written with the constraints of later steps.
set_max_transition 100 [all_outputs]
