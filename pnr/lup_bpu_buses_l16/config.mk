export DESIGN_NAME = lup_bpu_buses_l16
MACROS :=

# The die is set by the ports. About 12,900 of them, 5,760 the entries of
# the off-diagonal PEs, take about one M4 and M5 track in two at the edge,
# around a few thousand cells.
export DIE_AREA = 0 0 320 320
export CORE_AREA = 2 2 318 318
export PLACE_DENSITY = 0.60
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
