export DESIGN_NAME = lup_ipu_l16
MACROS := fakeram7_64x256

# The die of the 8-user interpolator scaled by 1.71 for about 23,600 ports,
# a pin on about three tracks in five. The sixteen RAMs keep that unit's
# columns (macros.tcl).
export DIE_AREA = 0 0 500 500
export CORE_AREA = 2 2 498 498
export PLACE_DENSITY = 0.55
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export MACRO_PLACEMENT_TCL := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))/macros.tcl
export POST_FLOORPLAN_TCL := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))/ports.tcl

# Hold is repaired to 20 ps, as for the 8-user basepoint unit, since 10 ps
# left an internal path 2 ps short after routing.
export HOLD_SLACK_MARGIN = 20

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
