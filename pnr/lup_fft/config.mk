export DESIGN_NAME = lup_fft
MACROS :=

export CORE_UTILIZATION = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
