export DESIGN_NAME = lup_pic_walk_l16
MACROS :=

# The die is set by the ports, not the cells. The soft-input terms of four
# basepoint units, the job contexts and the operands of sixteen lanes make
# 40,657 ports, more than every M4 and M5 track at the edges of a die of
# useful size, so pins are also placed on M6 and M7. The die of 500 um gives
# 72,680 positions, a pin on a little over every other track.
export DIE_AREA = 0 0 500 500
export CORE_AREA = 2 2 498 498
export PLACE_DENSITY = 0.60
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export POST_FLOORPLAN_TCL := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))/../output_slew.tcl

export HOLD_SLACK_MARGIN = 20

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

# The ports are timed in a mode of each corner, as in the 16-layer
# interpolator. In one mode the ports' virtual clock took its early latency
# from the fast tree (350.7 ps) and its late one from the slow tree
# (578.4 ps), so every input path at the fast corner needed about 270 ps of
# hold buffers, and the hold repair of the clock tree step stalled at
# -271.4 ps after 160,000 buffers in the rows behind the pins.
export CORNERS =
export LIB_FILES = $(WC_NLDM_LIB_FILES)
export LAYER_PARASITICS_FILE = $(PNR_DIR)/lup_pic_walk_l16/scenes.tcl
