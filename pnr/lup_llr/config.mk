export DESIGN_NAME = lup_llr
MACROS :=

# The unit has about 11,600 ports, most of them the equalizer results, and
# its die is sized for a pin every other track.
export CORE_UTILIZATION = 30
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
