export DESIGN_NAME = lup_bpu
MACROS := fakeram7_64x256

export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# Hold is repaired to 20 ps rather than 10. With 10 ps the routed layout
# missed hold by 0.1 ps at the fast corner, into the row injection register
# (inj_q).
export HOLD_SLACK_MARGIN = 20

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
