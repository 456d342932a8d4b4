export DESIGN_NAME = lup_ipu
MACROS := fakeram7_64x256

# The die that 35% utilization gives. Its 30,712 ports would need more than
# every M4 and M5 track at the edges, so pins are also placed on M6 and M7,
# which route over the RAMs and give 50,076 positions, a pin on three
# tracks in five. A larger die was not used because it lengthens the wires
# between the pins and the logic.
export DIE_AREA = 0 0 345 345
export CORE_AREA = 2 2 343 343
export PLACE_DENSITY = 0.55
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# The RAMs block M1 to M4, so a RAM against the edge leaves the pins in front
# of it to climb over it on M6. The macro placer is held 60 um inside the
# die to avoid that, because the ports now take about 22 tracks a micron of
# every edge.
export RTLMP_FENCE_LX = 60
export RTLMP_FENCE_LY = 60
export RTLMP_FENCE_UX = 285
export RTLMP_FENCE_UY = 285

# Hold is repaired to 40 ps. At 20 ps the routed layout missed hold by
# 4.8 ps at the slow corner, at a RAM data input fed straight from bpu_i,
# which routing delays less than the placement estimate.
export HOLD_SLACK_MARGIN = 40

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
