export DESIGN_NAME = lup_ipu_ctrl_l16
MACROS :=

# About 1,540 ports, which set the die rather than the cells.
export DIE_AREA = 0 0 70 70
export CORE_AREA = 2 2 68 68
export PLACE_DENSITY = 0.60
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
