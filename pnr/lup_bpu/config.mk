export DESIGN_NAME = lup_bpu
MACROS := fakeram7_64x256

export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# Hold is repaired to 40 ps. With 20 ps the routed layout missed hold by
# 4.2 ps at the fast corner, from row_q into the H RAM's data input.
export HOLD_SLACK_MARGIN = 40

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
