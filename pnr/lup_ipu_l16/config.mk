export DESIGN_NAME = lup_ipu_l16
MACROS := fakeram7_64x256

# The 92,600 ports set the die. Pins go on M4 and M6 at the left and right
# edges and on M3, M5 and M7 at the top and bottom, which gives 140,672
# positions on a die of 700 um, a pin on two tracks in three. The
# layers that run across an edge carry about 46 nets a micron after the
# global router's derating, and these ports bring 33, so a smaller die would
# leave too little room at the edges for the logic's own wires. M3 is used,
# rather than a still larger die, to keep the wires from the pins short.
export DIE_AREA = 0 0 700 700
export CORE_AREA = 2 2 698 698
export PLACE_DENSITY = 0.55
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M3 M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export MACRO_PLACEMENT_TCL := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))/macros.tcl
export POST_FLOORPLAN_TCL := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))/../output_slew.tcl

# Detailed routing leaves shorts and end-of-line faults between port nets
# at the top and bottom edges, where the pins take every M3, M5 and M7 track
# near the corners. The post-route hook mends what it can and has the router
# go on from there, which about halves them.
#
# The ends of those edges stay open to pins. Closed to pins, they put a pin
# on every track of the 100 um beside them, and global routing overflowed
# there.
export POST_DETAIL_ROUTE_TCL := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))/../../tools/pnr_finish_route.tcl

# Hold is repaired to 20 ps, as for the 8-user basepoint unit, since 10 ps
# left an internal path 2 ps short after routing.
export HOLD_SLACK_MARGIN = 20

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

# This unit alone times its ports in a mode of each corner. The ports'
# virtual clock follows the clock tree, and in one mode it has one latency
# for both corners, early from the fast tree and late from the slow one. On
# this die the two trees lie about 350 ps apart, so every port path at the
# fast corner was padded for that gap, and hold repair did not close. With
# a mode each, every port keeps the unit constraints' minimum and maximum
# delays at both corners and is timed against the tree of its own corner.
#
# The libraries of both corners are read once without a scene. The flow
# sources LAYER_PARASITICS_FILE in every step right after the constraints,
# and scenes.tcl builds the modes and scenes there.
export CORNERS =
export LIB_FILES = $(WC_NLDM_LIB_FILES)
export LAYER_PARASITICS_FILE = $(PNR_DIR)/lup_ipu_l16/scenes.tcl
