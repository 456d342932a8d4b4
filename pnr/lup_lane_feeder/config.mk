export DESIGN_NAME = lup_lane_feeder
MACROS := fakeram7_64x256

# With the H ring the staging has the 24 macros of the 16-layer lane feeder,
# so it takes that unit's die and macro placement by write data tile.
export DIE_AREA = 0 0 434 434
export CORE_AREA = 2 2 432 432
export PLACE_DENSITY = 0.55
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export MACRO_PLACEMENT_TCL := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))/macros.tcl

# Hold is repaired to 20 ps, since at 10 ps the routed layout held only
# +1.8 ps at the fast corner, from lane_data_q to the output lane_o.
export HOLD_SLACK_MARGIN = 20

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
