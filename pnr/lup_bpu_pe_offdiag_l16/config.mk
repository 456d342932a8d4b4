export DESIGN_NAME = lup_bpu_pe_offdiag_l16
MACROS :=

export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
