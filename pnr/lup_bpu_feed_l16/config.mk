export DESIGN_NAME = lup_bpu_feed_l16
MACROS := fakeram7_64x256

# The die is set by the ports. About 10,700 of them, most of them the job
# contexts and the rows and terms to and from the array and the bias engine,
# take about one M4 and M5 track in two at the edge.
export DIE_AREA = 0 0 270 270
export CORE_AREA = 2 2 268 268
export PLACE_DENSITY = 0.60
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# The six RAMs block M1 to M4. They are held 40 um inside the die, so that
# the pins in front of them need not climb over them.
export RTLMP_FENCE_LX = 40
export RTLMP_FENCE_LY = 40
export RTLMP_FENCE_UX = 230
export RTLMP_FENCE_UY = 230

# Hold is repaired to 20 ps, as in the 8-user unit, whose row injection
# register (inj_q) missed hold by 0.1 ps at the fast corner with 10 ps.
export HOLD_SLACK_MARGIN = 20

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
