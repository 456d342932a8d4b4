export DESIGN_NAME = lup_ipu
MACROS := fakeram7_64x256

# The eight RAMs take some 40% of the area, and the unit has about
# 12,400 ports, which fill the edges at a pin every track.
export CORE_UTILIZATION = 35
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Hold is repaired to 20 ps, since at 10 ps the layout of the channel-set
# sources missed hold by 0.5 ps at the slow corner on an input of the terms.
export HOLD_SLACK_MARGIN = 20

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
