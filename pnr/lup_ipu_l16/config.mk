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

# Hold is repaired to 20 ps rather than 10, the margin of the 8-user
# basepoint unit. With 10 ps one register path missed hold at the fast corner
# by 2.0 ps, and with 30 ps an output missed by 43.5 ps.
export HOLD_SLACK_MARGIN = 20

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
