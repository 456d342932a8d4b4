export DESIGN_NAME = lup_ipu_store_l16
MACROS := fakeram7_64x256

# About 18,400 ports, nearly all in bpu_i and the soft-input terms. Pins go
# on M4 and M6 at the left and right edges and on M5 and M7 at the top and
# bottom, as in the 8-user interpolator. A die of 240 um gives them a pin
# position on about every other track and keeps the cells near half the core.
export DIE_AREA = 0 0 240 240
export CORE_AREA = 2 2 238 238
export PLACE_DENSITY = 0.55
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# The RAMs block M1 to M4, so the macro placer is held 40 um inside the die
# to keep the pins in front of them off the macros.
export RTLMP_FENCE_LX = 40
export RTLMP_FENCE_LY = 40
export RTLMP_FENCE_UX = 200
export RTLMP_FENCE_UY = 200
export POST_FLOORPLAN_TCL := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))/../output_slew.tcl

export HOLD_SLACK_MARGIN = 20

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
