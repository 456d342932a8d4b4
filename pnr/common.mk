# Shared by the layout of every unit: a unit's config.mk sets DESIGN_NAME,
# its floorplan and MACROS, then includes this file. WORK_HOME is the unit's
# build folder, which also holds the synthesized netlist.

PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export SYNTH_NETLIST_FILES = $(WORK_HOME)/synth/$(DESIGN_NAME).v
export SDC_FILE = $(PNR_DIR)/unit.sdc

# slow and fast corners for every timing step
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

export NUM_CORES ?= 3

# timing repair aims a little past zero, because extraction after
# detailed routing moves the slack by a few picoseconds
export SETUP_SLACK_MARGIN ?= 10
export HOLD_SLACK_MARGIN ?= 10

export POST_CTS_TCL = $(PNR_DIR)/hold.tcl
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/report.tcl
