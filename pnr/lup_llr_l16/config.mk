export DESIGN_NAME = lup_llr_l16
MACROS := fakeram7_64x256

# The unit has about 21,400 ports, most of them the equalizer results of
# sixteen users, and needs a die of some six times its area to give them a
# pin every other track.
export DIE_AREA = 0 0 520 520
export CORE_AREA = 2 2 518 518
export PLACE_DENSITY = 0.55
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
