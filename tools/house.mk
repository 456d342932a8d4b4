# House tools: the simulator, synthesis, place and route and equivalence.
# The Makefile reaches them only through the names defined here.

SIM := poppy
SYN := gatesyn
PNR := laypnr
EQUIV := eqcheck

# one test, named by its entry in the test list
# usage: $(call sim_test,NAME)
sim_test = $(SIM) sim -f $($(1).f) --top $($(1).top) --seed $($(1).seed) +seed=$($(1).seed) \
  $(if $($(1).random),--two-state=random:$($(1).seed) --two-state-module $($(1).random)) \
  $($(1).args)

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

# synthesis of the units that set the clock, each alone at the slow corner
SYN_UNITS := lup_bpu lup_ipu lup_eq_lane lup_fft_lane
lup_bpu.syn := syn/lup_bpu.f syn/lup_bpu.sdc $(BUILD_DIR)/synth/lup_bpu keep
lup_ipu.syn := syn/lup_ipu.f syn/lup_ipu.sdc $(BUILD_DIR)/synth/lup_ipu
lup_eq_lane.syn := syn/lup_eq.f syn/lup_eq.sdc $(BUILD_DIR)/synth/lup_eq_lane
lup_fft_lane.syn := syn/lup_fft_lane.f syn/lup_fft_lane.sdc $(BUILD_DIR)/synth/lup_fft_lane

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
	  [ "$$wns" = 0.0000 ] || status=1;) \
	exit $$status
