export DESIGN_NAME = lup_ipu_lane_l16
MACROS :=

# About 20,200 ports, nearly all in the interpolated rows and terms at the
# output. Pins go on M4 to M7 as in the 8-user interpolator, whose cells
# and die are of the same size.
export DIE_AREA = 0 0 345 345
export CORE_AREA = 2 2 343 343
export PLACE_DENSITY = 0.55
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export POST_FLOORPLAN_TCL := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))/../output_slew.tcl

export HOLD_SLACK_MARGIN = 20

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
