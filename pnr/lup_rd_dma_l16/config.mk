export DESIGN_NAME = lup_rd_dma_l16
MACROS :=

# about 5,800 ports, a pin every other track
export DIE_AREA = 0 0 140 140
export CORE_AREA = 2 2 138 138
export PLACE_DENSITY = 0.60
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
