export DESIGN_NAME = lup_lane_feeder_l16
MACROS := fakeram7_64x256

# The sixteen staging RAMs with their halos take some 60% of the core.
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
