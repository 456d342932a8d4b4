export DESIGN_NAME = lup_bpu_ctrl_l16
MACROS :=

export DIE_AREA = 0 0 20 20
export CORE_AREA = 2 2 18 18
export PLACE_DENSITY = 0.60

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
