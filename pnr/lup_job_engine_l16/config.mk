export DESIGN_NAME = lup_job_engine_l16
MACROS :=

# about 4,300 ports, a pin every other track
export DIE_AREA = 0 0 115 115
export CORE_AREA = 2 2 113 113
export PLACE_DENSITY = 0.60
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
