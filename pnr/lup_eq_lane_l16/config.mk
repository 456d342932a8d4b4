export DESIGN_NAME = lup_eq_lane_l16
MACROS :=

# about 4,700 ports, a pin every other track
export DIE_AREA = 0 0 120 120
export CORE_AREA = 2 2 118 118
export PLACE_DENSITY = 0.60
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
