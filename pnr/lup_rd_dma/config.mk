export DESIGN_NAME = lup_rd_dma
MACROS :=

# The unit has about 4,900 ports, the 1,024-bit read data twice among them.
# The die gives them a pin every other track and is about four times the
# cell area of the layout.
export DIE_AREA = 0 0 120 120
export CORE_AREA = 2 2 118 118
export PLACE_DENSITY = 0.60
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
