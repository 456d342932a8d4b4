export DESIGN_NAME = lup_ipu_l16
MACROS := fakeram7_64x256

# The 92,600 ports set the die. Pins go on M4, M6 and M8 at the left and
# right edges and on M3, M5, M7 and M9 at the top and bottom, at least two
# tracks apart on each layer, so that every pin keeps a free track beside it
# for the router. A die of 800 um gives 100,356 such positions, so the pins
# take about 92% of them. At one pin a track, the pin placer filled every
# track of some edge stretches, and the router left shorts between port nets
# there. Signals route up to M9, whose tracks the pins need.
export DIE_AREA = 0 0 800 800
export CORE_AREA = 2 2 798 798
export PLACE_DENSITY = 0.55
export MAX_ROUTING_LAYER = M9
export IO_PLACER_H = M4 M6 M8
export IO_PLACER_V = M3 M5 M7 M9
export PLACE_PINS_ARGS = -min_distance 2 -min_distance_in_tracks
export MACRO_PLACEMENT_TCL := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))/macros.tcl
export POST_FLOORPLAN_TCL := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))/../output_slew.tcl

# The post-route hook mends what detailed routing leaves and has the router
# go on from there.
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
