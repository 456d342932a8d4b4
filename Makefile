# Lupine-MUD checks. Commands of the simulator and synthesis are in tools/house.mk.

SHELL := /bin/bash
.DEFAULT_GOAL := check

BUILDS := fr2 fr1 l16
BUILD_DIR := build
JOBS ?= $(shell nproc)
TEST_TIMEOUT ?= 1200

VERILATOR ?= verilator
SLANG ?= slang
VERIBLE_FORMAT ?= verible-verilog-format
VERIBLE_FLAGS := --port_declarations_indentation=indent --named_port_indentation=indent \
  --named_parameter_indentation=indent --formal_parameters_indentation=indent

LINT_WAIVERS := rtl/lint_waivers.vlt
SIM_MACROS := rtl/lup_sim_macros.f

include tools/house.mk
include dv/tests.mk

ALL_TESTS := $(TESTS) $(KNOWN_ISSUES)

# fail with the names of missing files of a file list
# usage: $(call check_list,FILELIST)
check_list = test -f $(1) || { echo "$(1): file list is missing"; exit 1; }; \
  missing=$$(sed -e 's@//.*@@' -e 's@\#.*@@' $(1) | grep -v -E '^[[:space:]]*([-+]|$$)' | \
    while read -r f; do [ -f "$$f" ] || printf ' %s' "$$f"; done); \
  [ -z "$$missing" ] || { echo "$(1): missing$$missing"; exit 1; }

.PHONY: check lint elab test test-verilator test-results format-check

# every step runs, so one report shows all failures
check:
	@status=0; \
	$(MAKE) --no-print-directory -k lint || status=1; \
	$(MAKE) --no-print-directory -k elab || status=1; \
	$(MAKE) --no-print-directory test || status=1; \
	exit $$status

# lint
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	@$(call check_list,rtl/lup_$*.f)
	@status=0; \
	echo "lint lup_$* with Verilator"; \
	$(VERILATOR) --lint-only -Wall --top-module lup_$* $(LINT_WAIVERS) -f $(SIM_MACROS) \
	  -f rtl/lup_$*.f || status=1; \
	echo "lint lup_$* with slang"; \
	$(SLANG) --quiet --top lup_$* -f $(SIM_MACROS) -f rtl/lup_$*.f || status=1; \
	exit $$status

# synthesis lint
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@$(call check_list,rtl/lup_$*.f)
	@$(syn_platform_check)
	@mkdir -p $(BUILD_DIR)/elab
	@echo "synthesis lint of lup_$*, log in $(BUILD_DIR)/elab/lup_$*.log"
	@$(call syn_lint,lup_$*,rtl/lup_$*.f) > $(BUILD_DIR)/elab/lup_$*.log 2>&1 || \
	  { cat $(BUILD_DIR)/elab/lup_$*.log; exit 1; }

# tests in the simulator, or in Verilator for coverage
test: TEST_DIR := $(BUILD_DIR)/test
test-verilator: TEST_DIR := $(BUILD_DIR)/vtest

test test-verilator:
	@rm -rf $(TEST_DIR) && mkdir -p $(TEST_DIR)
	@$(MAKE) --no-print-directory -k -j$(JOBS) TEST_DIR=$(TEST_DIR) test-results || true
	@pass=0; fail=0; \
	for t in $(TESTS); do \
	  if [ "$$(cat $(TEST_DIR)/$$t.result 2>/dev/null)" = PASS ]; then pass=$$((pass + 1)); \
	  else fail=$$((fail + 1)); echo "FAILED $$t, see $(TEST_DIR)/$$t.log"; fi; \
	done; \
	for t in $(KNOWN_ISSUES); do \
	  if [ "$$(cat $(TEST_DIR)/$$t.result 2>/dev/null)" = PASS ]; then \
	    echo "known issue $$t passes now, move it to TESTS"; \
	  else echo "known issue $$t fails, see $(TEST_DIR)/$$t.log"; fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ] && [ $$pass -gt 0 ]

test-results: $(addprefix $(TEST_DIR)/,$(addsuffix .result,$(ALL_TESTS)))

# one test: the simulator or Verilator must exit 0 and the bench must print its pass line
run_sim = $(call sim_test,$(1))
run_verilator = $(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique -j 2 --Mdir $(TEST_DIR)/$(1).obj -o sim \
    -f $($(1).f) --top-module $($(1).top) && \
  $(TEST_DIR)/$(1).obj/sim +seed=$($(1).seed) +verilator+seed+$($(1).seed) \
    $(if $($(1).random),+verilator+rand+reset+2) $($(1).args)
runner = $(if $(filter $(BUILD_DIR)/vtest,$(TEST_DIR)),run_verilator,run_sim)

define test_recipe
@log=$(TEST_DIR)/$*.log; \
if [ -z "$($*.f)" ] || [ -z "$($*.top)" ]; then \
  echo "$*: not in the test list" > $$log; \
elif ! ( $(call check_list,$($*.f)) ) > $$log 2>&1; then \
  true; \
else \
  timeout $(TEST_TIMEOUT) bash -c '$(call $(runner),$*)' >> $$log 2>&1; \
  echo "exit status $$?" >> $$log; \
fi; \
if grep -q '^exit status 0$$' $$log && grep -q '^TEST PASSED' $$log; then echo PASS > $@; \
else echo FAIL > $@; fi; \
echo "$$(cat $@) $*"
endef

$(BUILD_DIR)/test/%.result:
	$(test_recipe)

$(BUILD_DIR)/vtest/%.result:
	$(test_recipe)

# single tests in a folder of their own, in the simulator:
#   make TEST_DIR=build/mine build/mine/NAME.result
TEST_DIR ?= $(BUILD_DIR)/test
ifeq ($(filter $(BUILD_DIR)/test $(BUILD_DIR)/vtest $(BUILD_DIR)/coverage/run,$(TEST_DIR)),)
$(TEST_DIR)/%.result:
	@mkdir -p $(TEST_DIR)
	$(test_recipe)
endif

# formatting, checked on the files given in FILES
format-check:
	@status=0; \
	for f in $(strip $(FILES)); do \
	  $(VERIBLE_FORMAT) $(VERIBLE_FLAGS) $$f | diff -q - $$f > /dev/null || \
	    { echo "$$f needs formatting"; status=1; }; \
	done; \
	exit $$status

# mutation check: deliberate test faults, each applied to its own copy of rtl/
.PHONY: mutants mutant-sim

MUTANT_TIMEOUT ?= 300

mutants:
	@MUTANT_JOBS=$(JOBS) MUTANT_TIMEOUT=$(MUTANT_TIMEOUT) SLANG=$(SLANG) dv/mutants/run.sh

# one test of the list against a mutant copy, its file list given as NAME.f=...
mutant-sim:
	@$(call sim_test,$(MUTANT_TEST)); status=$$?; echo "exit status $$status"; exit $$status

# accuracy and gating study of the number format against the float detector, for the
# 8-user builds and for the 16-layer build
.PHONY: study

study:
	@status=0; \
	for stride in 5 15; do python3 dv/py/format_study.py --stride $$stride || status=1; done; \
	for stride in 5 15; do python3 dv/py/format_study.py --users 16 --stride $$stride || status=1; done; \
	exit $$status

# formal proofs of dv/formal/proofs.txt, one result line each
.PHONY: formal

formal:
	@FORMAL_JOBS=$(JOBS) dv/formal/run.sh $(BUILD_DIR)/formal

# coverage: the tests in Verilator with line, branch and cover point counters,
# reported for the RTL under rtl/ against the required minimum
.PHONY: coverage coverage-builds coverage-results

COVERAGE_DIR := $(BUILD_DIR)/coverage
COVERAGE_MIN := 90
COVERAGE_SCRIPT := python3 dv/coverage/coverage.py
COVERAGE_UNIVERSE := $(COVERAGE_DIR)/universe/universe.dat
# a cover point that no test hits fails the report; empty to list it only
COVERAGE_REQUIRE_COVER ?= 1
# The FR1 carrier runs some 20 minutes in a coverage build on a loaded
# machine, so the coverage runs get a longer limit than the simulator's.
COVERAGE_TIMEOUT ?= 3600
# C++ optimization of the coverage builds. The top-level bench compiles its
# main process into one function of some 200,000 lines, which takes the
# compiler minutes without optimization and far longer with it.
COVERAGE_OPT ?= -O0

# The options of run_verilator, with the counters. Without a -j of its own
# the C++ build takes its jobs from JOBS, so that a large bench compiles on
# every core that the other builds leave free.
COVERAGE_VERILATOR = $(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique --coverage-line --coverage-user \
  -MAKEFLAGS "OPT_FAST=$(COVERAGE_OPT) OPT_SLOW=$(COVERAGE_OPT) OPT_GLOBAL=$(COVERAGE_OPT)"

# Tests whose file list holds no RTL (the reference model's) add nothing and
# are left out. The longest runs are listed first, so that they start first
# once every build is done. Make starts a run whose build has just finished
# after others that were waiting, so builds and runs are kept apart.
COVERAGE_LONG := fr1_carrier top_fr2_carrier top_fr2_carrier_beamspace
COVERAGE_TESTS := $(shell $(COVERAGE_SCRIPT) tests $(foreach t,$(TESTS),$(t)=$($(t).f)))
COVERAGE_TESTS := $(foreach t,$(COVERAGE_LONG),$(filter $(t),$(COVERAGE_TESTS))) \
  $(filter-out $(COVERAGE_LONG),$(COVERAGE_TESTS))

# Tests with the same file list and top share one build, named by both, so
# that each bench is compiled once.
coverage_build = $(COVERAGE_DIR)/obj/$(subst /,+,$($(1).f))@$($(1).top)
$(foreach t,$(COVERAGE_TESTS), \
  $(eval $(COVERAGE_DIR)/run/$(t).result: $(call coverage_build,$(t))/sim))

# The cover points are added where the bench holds lup_top. A failed build
# leaves a mark, so that the runs do not build it again.
$(COVERAGE_DIR)/obj/%/sim:
	@mkdir -p $(@D)
	@if [ -f $(@D)/build.failed ]; then echo "coverage build failed, see $(@D)/build.log"; exit 1; fi
	@list=$(subst +,/,$(firstword $(subst @, ,$*))); \
	bind=$$($(COVERAGE_SCRIPT) bind $$list) && \
	$(COVERAGE_VERILATOR) --Mdir $(@D) -o sim -f $$list $$bind \
	  --top-module $(lastword $(subst @, ,$*)) > $(@D)/build.log 2>&1 || \
	  { touch $(@D)/build.failed; echo "coverage build failed, see $(@D)/build.log"; exit 1; }

run_coverage = $(call coverage_build,$(1))/sim +seed=$($(1).seed) +verilator+seed+$($(1).seed) \
  $(if $($(1).random),+verilator+rand+reset+2) $($(1).args) \
  +verilator+coverage+file+$(TEST_DIR)/$(1).dat

$(COVERAGE_DIR)/run/%.result: runner = run_coverage
$(COVERAGE_DIR)/run/%.result:
	$(test_recipe)

# The report takes every test of the list with its file list and fails on a
# test that holds RTL and has no passing result, whatever step lost it.
coverage:
	@start=$$(date +%s); status=0; \
	rm -rf $(COVERAGE_DIR) && mkdir -p $(COVERAGE_DIR)/run; \
	$(MAKE) --no-print-directory -k -j$(JOBS) TEST_DIR=$(COVERAGE_DIR)/run coverage-builds || status=1; \
	$(MAKE) --no-print-directory -k -j$(JOBS) TEST_DIR=$(COVERAGE_DIR)/run \
	  TEST_TIMEOUT=$(COVERAGE_TIMEOUT) coverage-results || status=1; \
	$(COVERAGE_SCRIPT) report --dir $(COVERAGE_DIR) --universe $(COVERAGE_UNIVERSE) \
	  --lists $(foreach t,$(TESTS),$(t)=$($(t).f)) --known-issues $(KNOWN_ISSUES) \
	  --threshold $(COVERAGE_MIN) $(if $(COVERAGE_REQUIRE_COVER),--require-cover) || status=1; \
	echo "coverage took $$(($$(date +%s) - start)) s, report in $(COVERAGE_DIR)/report.txt"; \
	exit $$status

# the builds of the longest runs start first
coverage-builds: $(sort $(foreach t,$(COVERAGE_LONG),$(call coverage_build,$(t))/sim)) \
  $(COVERAGE_UNIVERSE) $(sort $(foreach t,$(COVERAGE_TESTS),$(call coverage_build,$(t))/sim))

coverage-results: $(COVERAGE_UNIVERSE) \
  $(addprefix $(COVERAGE_DIR)/run/,$(addsuffix .result,$(COVERAGE_TESTS)))

# both builds, stopped at time 0, so that units without a test count as missed
$(COVERAGE_UNIVERSE):
	@mkdir -p $(@D)
	@awk '!seen[$$0]++' rtl/lup_fr2.f rtl/lup_fr1.f > $(@D)/rtl.f
	@$(COVERAGE_VERILATOR) --Mdir $(@D)/obj -o sim -f $(SIM_MACROS) -f $(@D)/rtl.f \
	  dv/coverage/lup_cover_bind.sv dv/coverage/lup_cover_universe.sv \
	  --top-module lup_cover_universe > $(@D)/build.log 2>&1 && \
	$(@D)/obj/sim +verilator+coverage+file+$@ > $(@D)/run.log 2>&1 || \
	  { rm -f $@; echo "coverage universe failed, see $(@D)"; exit 1; }
