export DESIGN_NAME = lup_lane_feeder_l16
MACROS := fakeram7_64x256

# the die that 40% utilization gave, fixed for the macro placement
export DIE_AREA = 0 0 434 434
export CORE_AREA = 2 2 432 432
export PLACE_DENSITY = 0.55
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export MACRO_PLACEMENT_TCL := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))/macros.tcl

# Hold is repaired to 20 ps, since at 10 ps the routed layout held only
# +3.6 ps at the fast corner, from the hold register of a Y staging macro
# to rd_data_o.
export HOLD_SLACK_MARGIN = 20

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
