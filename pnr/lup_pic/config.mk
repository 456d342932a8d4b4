export DESIGN_NAME = lup_pic
MACROS :=

# The unit has about 22,300 ports, most of them the basepoint units' soft-input
# terms and the equalizer results, of which it reads only the tags. The die of
# 45% utilization gives them a pin on about three M4 or M5 tracks in five.
export DIE_AREA = 0 0 440 440
export CORE_AREA = 2 2 438 438
export PLACE_DENSITY = 0.60
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export POST_FLOORPLAN_TCL := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))/../output_slew.tcl

# Hold is repaired to 40 ps. With 20 ps the routed layout missed hold by
# 16.2 ps at the slow corner, at the walk's interp_q fed straight from soft_i.
export HOLD_SLACK_MARGIN = 40

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
