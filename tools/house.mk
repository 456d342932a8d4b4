# House tools: the simulator, synthesis, place and route and equivalence.
# The Makefile reaches them only through the names defined here.

SIM := poppy
SYN := gatesyn
PNR := laypnr
EQUIV := eqcheck

# one test, named by its entry in the test list
# usage: $(call sim_test,NAME)
sim_options = -f $($(1).f) --top $($(1).top) --seed $($(1).seed) +seed=$($(1).seed) \
  $(if $($(1).random),--two-state=random:$($(1).seed) --two-state-module $($(1).random)) \
  $($(1).args)
sim_test = $(SIM) sim $(call sim_options,$(1))

# Tests of the list as one batch, in which the simulator compiles a bench once
# for all of its tests with the same compile options, and runs JOBS rows at a
# time. Each test leaves DIR/NAME.log and DIR/NAME.result.
# usage: $(call sim_batch,DIR,NAMES,JOBS,TIMEOUT)
sim_batch = { $(foreach t,$(2),printf '%s\t%s\n' '$(t)' \
    '$(if $($(t).f),$(if $($(t).top),$(strip $(call sim_options,$(t)))))';) } > $(1)/lanes.txt && \
  SIM=$(SIM) tools/sim_batch.sh $(1) $(3) $(4)

# The RAM macros enter synthesis as the platform's port-only declarations,
# never as the simulation models.
SYN_PLATFORM = $(FLOW_HOME)/platforms/asap7
SYN_MACRO_STUBS = $(SYN_PLATFORM)/verilog/fakeram7_64x256.sv $(SYN_PLATFORM)/verilog/fakeram7_256x256.sv

# synthesis lint of one build: no latch, loop, undriven or multiply driven net
# usage: $(call syn_lint,TOP,FILELIST)
syn_lint = $(SYN) lint --top $(1) --rules chip --no-latches \
  $(addprefix --ours ,$(SYN_MACRO_STUBS)) --empty-blackboxes -f $(2)

syn_platform_check = test -n "$(FLOW_HOME)" && test -d "$(SYN_PLATFORM)" || \
  { echo "FLOW_HOME does not point to the flow with the asap7 platform"; exit 1; }

.PHONY: tool-versions
tool-versions:
	@$(SIM) --version
	@$(SYN) --version
	@$(PNR) -version
	@$(EQUIV) --version

# synthesis of every unit, each alone at the slow corner
SYN_UNITS := lup_bpu lup_ipu lup_eq_lane lup_fft_lane
lup_bpu.syn := syn/lup_bpu.f syn/lup_bpu.sdc $(BUILD_DIR)/synth/lup_bpu keep
lup_ipu.syn := syn/lup_ipu.f syn/lup_ipu.sdc $(BUILD_DIR)/synth/lup_ipu
lup_eq_lane.syn := syn/lup_eq.f syn/lup_eq.sdc $(BUILD_DIR)/synth/lup_eq_lane
lup_fft_lane.syn := syn/lup_fft_lane.f syn/lup_fft_lane.sdc $(BUILD_DIR)/synth/lup_fft_lane

# the whole FFT, every lane with the stage control they share
SYN_UNITS += lup_fft
lup_fft.syn := syn/lup_fft.f syn/unit.sdc $(BUILD_DIR)/synth/lup_fft

# the 16-layer build's basepoint unit and its parts
SYN_UNITS += lup_bpu_pe_diag_l16 lup_bpu_pe_offdiag_l16 lup_bpu_ctrl_l16
lup_bpu_pe_diag_l16.syn := syn/lup_bpu_pe_diag_l16.f syn/lup_bpu.sdc $(BUILD_DIR)/synth/lup_bpu_pe_diag_l16 keep
lup_bpu_pe_offdiag_l16.syn := syn/lup_bpu_pe_offdiag_l16.f syn/lup_bpu.sdc $(BUILD_DIR)/synth/lup_bpu_pe_offdiag_l16 keep
lup_bpu_ctrl_l16.syn := syn/lup_bpu_ctrl_l16.f syn/lup_bpu.sdc $(BUILD_DIR)/synth/lup_bpu_ctrl_l16
SYN_UNITS += lup_bpu_rsqrt lup_bias_engine_l16
lup_bpu_rsqrt.syn := syn/lup_bpu_rsqrt.f syn/lup_bpu.sdc $(BUILD_DIR)/synth/lup_bpu_rsqrt
lup_bias_engine_l16.syn := syn/lup_bias_engine_l16.f syn/lup_bpu.sdc $(BUILD_DIR)/synth/lup_bias_engine_l16
SYN_UNITS += lup_bpu_l16
lup_bpu_l16.syn := syn/lup_bpu_l16.f syn/lup_bpu.sdc $(BUILD_DIR)/synth/lup_bpu_l16 keep
SYN_UNITS += lup_bpu_feed_l16 lup_bpu_buses_l16
lup_bpu_feed_l16.syn := syn/lup_bpu_feed_l16.f syn/lup_bpu.sdc $(BUILD_DIR)/synth/lup_bpu_feed_l16 keep
lup_bpu_buses_l16.syn := syn/lup_bpu_buses_l16.f syn/lup_bpu.sdc $(BUILD_DIR)/synth/lup_bpu_buses_l16 keep

# the other units of the FR2 build, and the FR1 units that differ from them
SYN_UNITS += lup_job_engine lup_rd_dma lup_lane_feeder lup_wr_dma lup_llr
SYN_UNITS += lup_job_engine_fr1 lup_eq_lane_fr1
lup_job_engine.syn := syn/lup_job_engine.f syn/unit.sdc $(BUILD_DIR)/synth/lup_job_engine
lup_rd_dma.syn := syn/lup_rd_dma.f syn/unit.sdc $(BUILD_DIR)/synth/lup_rd_dma
lup_lane_feeder.syn := syn/lup_lane_feeder.f syn/unit.sdc $(BUILD_DIR)/synth/lup_lane_feeder
lup_wr_dma.syn := syn/lup_wr_dma.f syn/unit.sdc $(BUILD_DIR)/synth/lup_wr_dma
lup_llr.syn := syn/lup_llr.f syn/unit.sdc $(BUILD_DIR)/synth/lup_llr
lup_job_engine_fr1.syn := syn/lup_job_engine_fr1.f syn/unit.sdc $(BUILD_DIR)/synth/lup_job_engine_fr1
lup_eq_lane_fr1.syn := syn/lup_eq_fr1.f syn/unit.sdc $(BUILD_DIR)/synth/lup_eq_lane_fr1

# the interpolator and the equalizer lane of the 16-layer build
SYN_UNITS += lup_ipu_l16 lup_eq_lane_l16
lup_ipu_l16.syn := syn/lup_ipu_l16.f syn/lup_ipu.sdc $(BUILD_DIR)/synth/lup_ipu_l16
lup_eq_lane_l16.syn := syn/lup_eq_l16.f syn/unit.sdc $(BUILD_DIR)/synth/lup_eq_lane_l16
SYN_UNITS += lup_ipu_store_l16 lup_ipu_ctrl_l16 lup_ipu_lane_l16
lup_ipu_store_l16.syn := syn/lup_ipu_store_l16.f syn/lup_ipu.sdc $(BUILD_DIR)/synth/lup_ipu_store_l16
lup_ipu_ctrl_l16.syn := syn/lup_ipu_ctrl_l16.f syn/lup_ipu.sdc $(BUILD_DIR)/synth/lup_ipu_ctrl_l16
lup_ipu_lane_l16.syn := syn/lup_ipu_lane_l16.f syn/lup_ipu.sdc $(BUILD_DIR)/synth/lup_ipu_lane_l16

.PHONY: synth-units
synth-units:
	@$(syn_platform_check)
	@mkdir -p $(BUILD_DIR)/synth
	@status=0; \
	$(foreach unit,$(SYN_UNITS), \
	  $(SYN) tools/synth_unit.tcl $(unit) $($(unit).syn) \
	    > $(BUILD_DIR)/synth/$(unit).log 2>&1 || status=1; \
	  wns=$$(sed -n 's/^wns //p' $(BUILD_DIR)/synth/$(unit).log | tail -n 1); \
	  area=$$(sed -n 's/^area //p' $(BUILD_DIR)/synth/$(unit).log | tail -n 1); \
	  echo "$(unit): worst negative slack $${wns:-missing} ps, area $${area:-missing} um2"; \
	  [ "$$wns" = 0.0000 ] || status=1; \
	  ! grep -m 3 '^Warning: \[SDC-' $(BUILD_DIR)/synth/$(unit).log || status=1;) \
	exit $$status

# the 16-layer build's units that differ from the FR1 ones
SYN_UNITS += lup_job_engine_l16 lup_rd_dma_l16 lup_wr_dma_l16 lup_llr_l16
lup_job_engine_l16.syn := syn/lup_job_engine_l16.f syn/unit.sdc $(BUILD_DIR)/synth/lup_job_engine_l16
lup_rd_dma_l16.syn := syn/lup_rd_dma_l16.f syn/unit.sdc $(BUILD_DIR)/synth/lup_rd_dma_l16
lup_wr_dma_l16.syn := syn/lup_wr_dma_l16.f syn/unit.sdc $(BUILD_DIR)/synth/lup_wr_dma_l16
lup_llr_l16.syn := syn/lup_llr_l16.f syn/unit.sdc $(BUILD_DIR)/synth/lup_llr_l16
SYN_UNITS += lup_lane_feeder_l16
lup_lane_feeder_l16.syn := syn/lup_lane_feeder_l16.f syn/unit.sdc $(BUILD_DIR)/synth/lup_lane_feeder_l16

# the soft-input unit of the 8-user builds and of the 16-layer build
SYN_UNITS += lup_pic lup_pic_l16
lup_pic.syn := syn/lup_pic.f syn/unit.sdc $(BUILD_DIR)/synth/lup_pic keep
lup_pic_l16.syn := syn/lup_pic_l16.f syn/unit.sdc $(BUILD_DIR)/synth/lup_pic_l16 keep
SYN_UNITS += lup_pic_lane_l16 lup_pic_walk_l16
lup_pic_lane_l16.syn := syn/lup_pic_lane_l16.f syn/unit.sdc $(BUILD_DIR)/synth/lup_pic_lane_l16 keep
lup_pic_walk_l16.syn := syn/lup_pic_walk_l16.f syn/unit.sdc $(BUILD_DIR)/synth/lup_pic_walk_l16 keep

# Synthesis of both builds whole at the slow corner, RAM macros as black boxes.
# A netlist is made again when a file of its list, the SDC or the script changes.
SYN_TOP_SDC := syn/lup_top.sdc
SYN_THREADS ?= 4

# Another draw of the cells' order, in a folder of its own; 0 is the default
# build and gives the same netlist as a build without a seed.
SYN_SEED ?= 0
SYN_TOP_DIR = $(BUILD_DIR)/synth-top$(if $(filter-out 0,$(SYN_SEED)),-seed$(SYN_SEED))

# The 16-layer build is left out of make synth, because its estimate is past
# the memory of a shared machine; SYN_BUILDS=l16 runs it on its own.
SYN_BUILDS ?= fr2 fr1

syn_sources = $(shell sed -e 's@//.*@@' -e 's@\#.*@@' $(1) | grep -v -E '^[[:space:]]*([-+]|$$)')

define syn_top_rule
$(SYN_TOP_DIR)/lup_$(1).v: rtl/lup_$(1).f $(call syn_sources,rtl/lup_$(1).f) $(SYN_TOP_SDC) tools/synth_top.tcl
	@$$(syn_platform_check)
	@mkdir -p $(SYN_TOP_DIR)
	@echo "synthesis of lup_$(1), log in $(SYN_TOP_DIR)/lup_$(1).log"
	@rm -f $$@
	@sha256sum $(call syn_sources,rtl/lup_$(1).f) $(SYN_TOP_SDC) > $(SYN_TOP_DIR)/lup_$(1).sources
	@$(SYN) tools/synth_top.tcl lup_$(1) rtl/lup_$(1).f $(SYN_TOP_SDC) $(SYN_TOP_DIR) \
	  $(SYN_THREADS) $(SYN_SEED) > $(SYN_TOP_DIR)/lup_$(1).log 2>&1 || \
	  { rm -f $$@; grep -E '^ERROR' $(SYN_TOP_DIR)/lup_$(1).log; exit 1; }
endef
$(foreach build,$(BUILDS),$(eval $(call syn_top_rule,$(build))))

# one line a build from its log; the build fails on negative slack
syn_top_summary = log=$(SYN_TOP_DIR)/lup_$(1).log; \
  [ -f $(SYN_TOP_DIR)/lup_$(1).v ] || { echo "lup_$(1): no netlist, see $$log"; exit 1; }; \
  wns=$$(sed -n 's/^wns //p' $$log | tail -n 1); \
  tns=$$(sed -n 's/^tns //p' $$log | tail -n 1); \
  cells=$$(sed -n 's/^cells //p' $$log | tail -n 1); \
  registers=$$(sed -n 's/^registers //p' $$log | tail -n 1); \
  area=$$(sed -n 's/^area //p' $$log | tail -n 1); \
  echo "lup_$(1): worst negative slack $${wns:-missing} ps, total negative slack $${tns:-missing} ps," \
    "$${cells:-missing} cells ($${registers:-missing} registers), area $${area:-missing} um2"; \
  ! grep -m 3 '^Warning: \[SDC-' $$log && [ "$$wns" = 0.0000 ]

.PHONY: synth
synth:
	@status=0; \
	for build in $(SYN_BUILDS); do \
	  $(MAKE) --no-print-directory $(SYN_TOP_DIR)/lup_$$build.v || status=1; \
	done; \
	$(foreach build,$(SYN_BUILDS),( $(call syn_top_summary,$(build)) ) || status=1;) \
	exit $$status

# Gate-level simulation of one top-level test on the FR2 netlist, from x, with
# the kit's cell models without timing and the project's own RAM models. It
# passes on the bench's pass line and that of the reset check in dv/gls.
GLS_DIR = $(BUILD_DIR)/gls
GLS_TEST := top_e2e_small
GLS_LIST := dv/gls/tb_fr2_gls.f
GLS_CELLS = $(wildcard $(SYN_PLATFORM)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
  $(SYN_PLATFORM)/verilog/stdcell/empty.v
GLS_TIMEOUT ?= 21600
GLS_THREADS ?= 2

.PHONY: gls
gls: $(SYN_TOP_DIR)/lup_fr2.v
	@$(call check_list,$(GLS_LIST))
	@mkdir -p $(GLS_DIR)
	@echo "gate-level simulation of $(GLS_TEST), log in $(GLS_DIR)/$(GLS_TEST).log"
	@log=$(GLS_DIR)/$(GLS_TEST).log; \
	timeout $(GLS_TIMEOUT) $(SIM) sim --threads $(GLS_THREADS) -nospecify --timescale 1ns/1ps \
	  -f $(GLS_LIST) $< \
	  $(addprefix -v ,$(GLS_CELLS)) --top tb --seed $($(GLS_TEST).seed) \
	  +seed=$($(GLS_TEST).seed) $($(GLS_TEST).args) > $$log 2>&1; \
	echo "exit status $$?" >> $$log; \
	grep -m 5 '^ERROR' $$log; \
	grep -E '^(gls check|TEST |GLS |exit status)|checks, ' $$log; \
	grep -q '^exit status 0$$' $$log && grep -q '^TEST PASSED' $$log && \
	  grep -q '^GLS RESET CHECK PASSED' $$log

# layout of every unit, each alone, by the stock flow with the router, and
# the equivalence of each routed netlist with its RTL
PNR_UNITS := lup_eq_lane lup_fft_lane lup_ipu lup_bpu
PNR_UNITS += lup_job_engine lup_rd_dma lup_lane_feeder lup_wr_dma lup_llr
PNR_UNITS += lup_job_engine_fr1 lup_eq_lane_fr1
PNR_UNITS += lup_job_engine_l16 lup_rd_dma_l16 lup_wr_dma_l16 lup_llr_l16 lup_lane_feeder_l16
PNR_UNITS += lup_eq_lane_l16

# the 16-layer basepoint unit, too large for one layout, as its parts
PNR_UNITS += lup_bpu_pe_diag_l16 lup_bpu_pe_offdiag_l16 lup_bpu_rsqrt lup_bpu_ctrl_l16
PNR_UNITS += lup_bias_engine_l16
PNR_UNITS += lup_bpu_feed_l16 lup_bpu_buses_l16

# the 16-layer interpolator, whose ports need a die too large for one layout,
# as its parts: a basepoint unit's store, the shared control and the lane
# datapath
PNR_UNITS += lup_ipu_store_l16 lup_ipu_ctrl_l16 lup_ipu_lane_l16

# the whole FFT, larger than the lane alone and laid out beside it
PNR_UNITS += lup_fft

# the soft-input unit of the 8-user builds
PNR_UNITS += lup_pic

# the 16-layer soft-input unit, too large for one layout, as one of its lanes
# and the walk that feeds them
PNR_UNITS += lup_pic_lane_l16 lup_pic_walk_l16

PNR_THREADS ?= 3
PNR_EQUIV_BUDGET ?= 7200

# The basepoint unit is proved in two chained jobs (equiv_unit.sh), since one
# job from the RTL to the routed netlist gave no answer. The others take one.
lup_bpu.equiv := split

# the figures of the units named, as one table
pnr_summary = python3 pnr/summary.py $(BUILD_DIR)/pnr $(1)

.PHONY: pnr $(addprefix pnr-,$(PNR_UNITS))
pnr:
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || status=1; \
	done; \
	$(call pnr_summary,$(PNR_UNITS)) || status=1; \
	exit $$status

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@$(syn_platform_check)
	@echo "layout of $*, logs in $(BUILD_DIR)/pnr/$*"
	@rm -f $(BUILD_DIR)/pnr/$*/result.txt; \
	PNR_THREADS=$(PNR_THREADS) PNR_EQUIV_BUDGET=$(PNR_EQUIV_BUDGET) PNR_EQUIV=$($*.equiv) \
	  tools/pnr_unit.sh $* $(word 1,$($*.syn)) $(word 2,$($*.syn)) $(BUILD_DIR)/pnr/$* \
	  $(word 4,$($*.syn)); \
	status=$$?; \
	$(call pnr_summary,$*) || status=1; \
	exit $$status

# the two chained equivalence jobs alone, on a unit's finished layout
.PHONY: $(addprefix pnr-equiv-,$(PNR_UNITS))
$(addprefix pnr-equiv-,$(PNR_UNITS)): pnr-equiv-%:
	@$(syn_platform_check)
	@echo "equivalence of $*, logs in $(BUILD_DIR)/pnr/$*/eqcheck"
	@unit_dir=$(BUILD_DIR)/pnr/$*; \
	PNR_THREADS=$(PNR_THREADS) PNR_EQUIV_BUDGET=$(PNR_EQUIV_BUDGET) \
	  tools/equiv_unit.sh $* $(word 1,$($*.syn)) $$unit_dir/synth/$*.v $$unit_dir/synth/stages \
	  $$unit_dir/results/asap7/$*/base/6_final.v $$unit_dir/eqcheck > $$unit_dir/equiv.txt; \
	status=$$?; \
	cat $$unit_dir/equiv.txt; \
	exit $$status
