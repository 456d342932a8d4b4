export DESIGN_NAME = lup_llr_l16
MACROS := fakeram7_64x256

# The unit has about 21,400 ports, most of them the equalizer results of
# sixteen users. The die gives them a pin on about three tracks in five,
# more than the other units, because on a die of 520 um the clock tree was
# so deep that the outputs missed hold at the fast corner, where the ports'
# virtual clock keeps the late latency of the slow one.
export DIE_AREA = 0 0 440 440
export CORE_AREA = 2 2 438 438
export PLACE_DENSITY = 0.55
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# repair hold past the usual margin, because routing takes some back
export HOLD_SLACK_MARGIN = 30

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
