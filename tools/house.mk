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
