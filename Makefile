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

# the longest runs, which start first, longest first: the 16-layer carriers and
# random seeds, the FR1 carriers, the FR2 and FR1 random seeds, then the FR2
# carriers. The 16-layer error sequence, the longest run of make coverage, comes
# before the FR1 carriers, so that coverage builds the 16-layer bench first.
LONG_TESTS := l16_carrier_stride15 l16_carrier l16_irc_carrier l16_cs_carrier l16_soft_carrier \
  $(filter l16_random_%,$(ALL_TESTS)) l16_cs_random \
  l16_read_write_errors fr1_carrier fr1_irc_carrier fr1_cs_carrier fr1_soft_carrier \
  $(filter top_fr2_random_%,$(ALL_TESTS)) \
  $(filter fr1_random_%,$(ALL_TESTS)) top_cs_random fr1_cs_random \
  top_fr2_carrier top_fr2_carrier_beamspace top_irc_carrier top_irc_carrier_beamspace \
  top_cs_carrier top_cs_carrier_beamspace top_cs_carrier_stride5 top_soft_carrier \
  top_soft_carrier_beamspace

# fail with the names of missing files of a file list
# usage: $(call check_list,FILELIST)
check_list = test -f $(1) || { echo "$(1): file list is missing"; exit 1; }; \
  missing=$$(sed -e 's@//.*@@' -e 's@\#.*@@' $(1) | grep -v -E '^[[:space:]]*([-+]|$$)' | \
    while read -r f; do [ -f "$$f" ] || printf ' %s' "$$f"; done); \
  [ -z "$$missing" ] || { echo "$(1): missing$$missing"; exit 1; }

.PHONY: check lint elab test test-full test-verilator test-results format-check

# every step runs, so one report shows all failures; the builds are linted side
# by side, each with its output in one piece
check:
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(JOBS) --output-sync=target lint || status=1; \
	$(MAKE) --no-print-directory -k -j$(JOBS) --output-sync=target elab || status=1; \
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

# tests in the simulator, or in Verilator from one build of each bench. make
# test, which CI runs, leaves out the tests of TEST_FULL_ONLY (dv/tests.mk), and
# make test-full and make test-verilator run every test of the list.
test: TEST_DIR := $(BUILD_DIR)/test
test: RUN_TESTS := $(filter-out $(TEST_FULL_ONLY),$(TESTS))
test-full: TEST_DIR := $(BUILD_DIR)/test-full
test-verilator: TEST_DIR := $(BUILD_DIR)/vtest
RUN_TESTS = $(TESTS)

test test-full test-verilator:
	@unknown="$(filter-out $(TESTS),$(TEST_FULL_ONLY))"; \
	[ -z "$$unknown" ] || { echo "TEST_FULL_ONLY names tests that are not in TESTS:$$unknown"; exit 1; }
	@rm -rf $(TEST_DIR) && mkdir -p $(TEST_DIR)
	@$(if $(filter test-verilator,$@),$(MAKE) --no-print-directory -k -j$(JOBS) \
	  TEST_DIR=$(TEST_DIR) vtest-builds || true; \
	  $(MAKE) --no-print-directory -k -j$(JOBS) TEST_DIR=$(TEST_DIR) test-results || true, \
	  $(call sim_batch,$(TEST_DIR),$(call test_order,$(RUN_TESTS) $(KNOWN_ISSUES)),$(JOBS),$(TEST_TIMEOUT)))
	@pass=0; fail=0; \
	for t in $(RUN_TESTS); do \
	  if [ "$$(cat $(TEST_DIR)/$$t.result 2>/dev/null)" = PASS ]; then pass=$$((pass + 1)); \
	  else fail=$$((fail + 1)); echo "FAILED $$t, see $(TEST_DIR)/$$t.log"; fi; \
	done; \
	for t in $(KNOWN_ISSUES); do \
	  if [ "$$(cat $(TEST_DIR)/$$t.result 2>/dev/null)" = PASS ]; then \
	    echo "known issue $$t passes now, move it to TESTS"; \
	  else echo "known issue $$t fails, see $(TEST_DIR)/$$t.log"; fi; \
	done; \
	$(if $(filter test,$@),echo "$(words $(TEST_FULL_ONLY)) tests of TEST_FULL_ONLY left out (make test-full runs them)";) \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ] && [ $$pass -gt 0 ]

# The longest runs are listed first, so that they start first.
# usage: $(call test_order,NAMES)
test_order = $(filter $(1),$(LONG_TESTS)) $(filter-out $(LONG_TESTS),$(1))
TEST_ORDER := $(call test_order,$(ALL_TESTS))
test-results: $(addprefix $(TEST_DIR)/,$(addsuffix .result,$(TEST_ORDER)))

# Verilator builds, one for each bench (file list and top), which every test of
# the bench runs. The C++ compiler takes its jobs from the calling make. Long
# functions are split, because the compiler's optimization time grows faster
# than their length. Files are kept large, because every file loads the
# precompiled header of the model first. Only the top-level benches
# (dv/tb/tb_*.f) are compiled with optimization: their runs take minutes, and
# those of the unit benches take seconds, less than the optimization would
# cost. Of a top-level bench, only the design's evaluation and the classes are
# optimized (see below).
VERILATOR_FLAGS := --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique --output-split 200000 --output-split-cfuncs 1000
VERILATOR_OPT ?= -O1
VERILATOR_UNIT_OPT ?= -O0
bench_opt = $(if $(filter dv/tb/tb_%,$(1)),$(VERILATOR_OPT),$(VERILATOR_UNIT_OPT))

bench_build = $(1)/obj/$(subst /,+,$($(2).f))@$($(2).top)
bench_list = $(subst +,/,$(firstword $(subst @, ,$(1))))
bench_top = $(lastword $(subst @, ,$(1)))

# The files that hold only the bench's own processes (initial blocks that wait,
# with the tasks they call inlined) go to the list of slow code, which is
# compiled without optimization. They are a third of a top-level bench's C++
# and took most of its optimization time, while the runs spend their time in
# the design and in the model's classes. A file that also holds evaluation
# code of the design stays in the fast list. The parts of the initial blocks
# that are split off as functions of their own (eval_initial) do not count as
# evaluation code.
# usage: $(call bench_slow,DIR,TOP)
bench_slow = ( cd $(1) && \
  slow=$$(grep -l -s -E '^VlCoroutine V$(2)___024root___eval_initial__TOP__Vtiming' \
    V$(2)___024root__*.cpp | \
    xargs -r grep -L -E '^void V$(2)___024root___((nba|act|ico)_|eval_(body|triggers|phase)|eval\()' | \
    sed 's/\.cpp$$//' | tr '\n' ' ') && \
  printf '\nVM_CLASSES_FAST := $$(filter-out %s,$$(VM_CLASSES_FAST))\nVM_CLASSES_SLOW += %s\n' \
    "$$slow" "$$slow" >> V$(2)_classes.mk )

# Verilator's run-time library is the same for every build with the same
# options. It is compiled once for the builds of a folder, with optimization,
# from an empty module, and its objects are copied into each build before the
# build's own compilation. The copies are newer than the build's makefile, so
# they are not compiled again. A build whose library is missing compiles its
# own.
# usage: $(call verilator_build,DIR,TOP,OPTIONS,C++ OPTIMIZATION[,LIBRARY BUILD[,MAIN]])
verilator_build = $(VERILATOR) $(VERILATOR_FLAGS) $(3) --cc --exe $(or $(6),--main) --Mdir $(1) -o sim \
    --top-module $(2) && $(call bench_slow,$(1),$(2)) && \
  $(if $(5),{ cp $(5)/verilated*.o $(1)/ 2> /dev/null || true; } &&) \
  $(MAKE) --no-print-directory -C $(1) -f V$(2).mk OPT_FAST=$(strip $(4)) OPT_GLOBAL=$(strip $(4))

RUNTIME_TOP := lup_runtime

# usage: $(call runtime_recipe,OPTIONS)
define runtime_recipe
@mkdir -p $(@D)
@echo 'module $(RUNTIME_TOP); initial #1 $$finish; endmodule' > $(@D)/$(RUNTIME_TOP).sv
@{ $(call verilator_build,$(@D),$(RUNTIME_TOP),$(1) $(@D)/$(RUNTIME_TOP).sv,$(VERILATOR_OPT)); } \
  > $(@D)/build.log 2>&1 && times > $(@D)/build.cpu || echo "Verilator's library failed to build, see $(@D)/build.log"
endef

# Modules verilated apart as hierarchical blocks, each once for all of its
# instances, none by default (test plan, Verilator builds). Such a build runs
# the coverage harness instead of Verilator's main.
VERILATOR_HIER_BLOCKS ?=
hier_main = $(if $(VERILATOR_HIER_BLOCKS),--hierarchical $(1)/hier_blocks.vlt \
  $(abspath dv/coverage/coverage_main.cpp) -CFLAGS -DLUP_MODEL=V$(2))
hier_config = $(if $(VERILATOR_HIER_BLOCKS),{ echo '`verilator_config'; \
  printf 'hier_block -module "%s"\n' $(VERILATOR_HIER_BLOCKS); } > $(1)/hier_blocks.vlt &&)

# A failed build leaves a mark, so that the runs do not build it again. The
# options are taken by the shell first, so that a failed command in them
# fails the build.
# usage: $(call bench_recipe,OPTIONS)
define bench_recipe
@mkdir -p $(@D)
@if [ -f $(@D)/build.failed ]; then echo "build failed, see $(@D)/build.log"; exit 1; fi
@echo "Verilator build of $(call bench_top,$*) from $(call bench_list,$*)"
@{ ( $(call check_list,$(call bench_list,$*)) ) && options="$(1)" && $(call hier_config,$(@D)) \
  $(call verilator_build,$(@D),$(call bench_top,$*),-f $(call bench_list,$*) $$options, \
    $(call bench_opt,$(call bench_list,$*)),$(2),$(call hier_main,$(@D),$(call bench_top,$*))); } \
  > $(@D)/build.log 2>&1 && times > $(@D)/build.cpu || \
  { touch $(@D)/build.failed; echo "build failed, see $(@D)/build.log"; exit 1; }
endef

VTEST_DIR := $(BUILD_DIR)/vtest
$(foreach t,$(ALL_TESTS),$(eval $(VTEST_DIR)/$(t).result: $(call bench_build,$(VTEST_DIR),$(t))/sim))

$(VTEST_DIR)/runtime/sim:
	$(call runtime_recipe)

$(VTEST_DIR)/obj/%/sim: | $(VTEST_DIR)/runtime/sim
	$(call bench_recipe,,$(VTEST_DIR)/runtime)

# the builds of the longest runs start first, in the order of their runs, and
# make builds a bench that is named twice once
.PHONY: vtest-builds
vtest-builds: $(foreach t,$(filter $(ALL_TESTS),$(LONG_TESTS)), \
    $(call bench_build,$(VTEST_DIR),$(t))/sim) \
  $(sort $(foreach t,$(ALL_TESTS),$(call bench_build,$(VTEST_DIR),$(t))/sim))

# one test: the simulator or the bench's build must exit 0 and the bench must print its
# pass line
run_sim = $(call sim_test,$(1))
run_verilator = $(call bench_build,$(TEST_DIR),$(1))/sim +seed=$($(1).seed) \
  +verilator+seed+$($(1).seed) $(if $($(1).random),+verilator+rand+reset+2) $($(1).args)
runner = $(if $(filter $(VTEST_DIR),$(TEST_DIR)),run_verilator,run_sim)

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
times > $(basename $@).cpu; \
if grep -q '^exit status 0$$' $$log && grep -q '^TEST PASSED' $$log; then echo PASS > $@; \
else echo FAIL > $@; fi; \
echo "$$(cat $@) $*"
endef

$(BUILD_DIR)/test/%.result:
	$(test_recipe)

$(BUILD_DIR)/test-full/%.result:
	$(test_recipe)

$(VTEST_DIR)/%.result:
	$(test_recipe)

# single tests in a folder of their own, in the simulator:
#   make TEST_DIR=build/mine build/mine/NAME.result
TEST_DIR ?= $(BUILD_DIR)/test
ifeq ($(filter $(BUILD_DIR)/test $(BUILD_DIR)/test-full $(BUILD_DIR)/vtest $(BUILD_DIR)/coverage/run,$(TEST_DIR)),)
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

# the rows to run, every row of the table when empty
MUTANTS ?=

mutants:
	@MUTANT_JOBS=$(JOBS) MUTANT_TIMEOUT=$(MUTANT_TIMEOUT) SLANG=$(SLANG) dv/mutants/run.sh $(MUTANTS)

# one test of the list against a mutant copy, its file list given as NAME.f=...
mutant-sim:
	@$(call sim_test,$(MUTANT_TEST)); status=$$?; echo "exit status $$status"; exit $$status

# accuracy and gating study of the number format against the float detector, for the
# 8-user builds and for the 16-layer build, without and with interference vectors, with
# channel sets on a moving channel, and with soft input. A run is named KIND-USERS-STRIDE. The runs share
# nothing, so JOBS of them run side by side, longest first, each with its log and exit
# status in $(BUILD_DIR)/study, and the logs are printed in the order of STUDY_RUNS.
STUDY_DIR := $(BUILD_DIR)/study
STUDY_RUNS := plain-8-5 plain-8-15 plain-16-5 plain-16-15 irc-8-5 irc-8-15 irc-16-5 irc-16-15 \
  csets-8-5 csets-8-15 csets-16-5 csets-16-15 soft-8-5 soft-8-15 soft-16-5 soft-16-15
STUDY_LONG := soft-16-5 soft-16-15 soft-8-5 soft-8-15 csets-16-5 csets-8-5 csets-16-15 csets-8-15 \
  irc-16-5 irc-8-5

study_field = $(word $(1),$(subst -, ,$(2)))
study_args = $(if $(filter plain,$(call study_field,1,$(1))),,--$(call study_field,1,$(1))) \
  $(if $(filter 16,$(call study_field,2,$(1))),--users 16) --stride $(call study_field,3,$(1))

.PHONY: study study-runs

study:
	@rm -rf $(STUDY_DIR) && mkdir -p $(STUDY_DIR)
	@$(MAKE) --no-print-directory -k -j$(JOBS) study-runs
	@status=0; \
	for run in $(STUDY_RUNS); do \
	  cat $(STUDY_DIR)/$$run.log; \
	  result=$$(cat $(STUDY_DIR)/$$run.status 2>/dev/null); \
	  [ "$$result" = 0 ] || { echo "study $$run failed (exit status $${result:-missing}), see $(STUDY_DIR)/$$run.log"; status=1; }; \
	done; \
	exit $$status

study-runs: $(patsubst %,$(STUDY_DIR)/%.status,$(filter $(STUDY_RUNS),$(STUDY_LONG)) $(filter-out $(STUDY_LONG),$(STUDY_RUNS)))

$(STUDY_DIR)/%.status:
	@mkdir -p $(STUDY_DIR)
	@echo "study $*: format_study.py $(strip $(call study_args,$*)), log in $(STUDY_DIR)/$*.log"
	@python3 dv/py/format_study.py $(call study_args,$*) > $(STUDY_DIR)/$*.log 2>&1; echo $$? > $@

# formal proofs of dv/formal/proofs.txt, one result line each
.PHONY: formal

formal:
	@FORMAL_JOBS=$(JOBS) dv/formal/run.sh $(BUILD_DIR)/formal

# planted faults of dv/formal/faults.txt, each on its own copy of the sources, outside CI
.PHONY: formal-faults

formal-faults:
	@dv/formal/plant.sh $(BUILD_DIR)/formal_faults

# coverage: the tests in Verilator with line, branch and cover point counters,
# reported for the RTL under rtl/ against the required minimum. make coverage,
# which CI runs, leaves out the tests of COVERAGE_FULL_ONLY (dv/tests.mk), and
# make coverage-full runs every test. Both pass on the same rules.
.PHONY: coverage coverage-full coverage-builds coverage-results

COVERAGE_DIR := $(BUILD_DIR)/coverage
COVERAGE_MIN := 90
COVERAGE_SCRIPT := python3 dv/coverage/coverage.py
# a cover point that no test hits fails the report; empty to list it only
COVERAGE_REQUIRE_COVER ?= 1
# The FR1 carrier is the longest run, so the coverage runs get a longer limit
# than the simulator's.
COVERAGE_TIMEOUT ?= 3600
COVERAGE_FLAGS := --coverage-line --coverage-user

# ci or full, as the target sets it for the runs of the recursive make
COVERAGE_SCOPE ?= ci
COVERAGE_LEFT_OUT := $(if $(filter full,$(COVERAGE_SCOPE)),,$(COVERAGE_FULL_ONLY))

# The coverage script runs when the Makefile is read, so the lists below are
# made only for the goals that use them. The mutants alone call make a few
# hundred times, at about half a second of CPU time each with the lists.
COVERAGE_GOALS := coverage coverage-full coverage-builds coverage-results cpu-times \
  $(COVERAGE_DIR)/%
ifneq ($(filter $(COVERAGE_GOALS),$(MAKECMDGOALS)),)

# Tests whose file list holds no RTL (the reference model's) add nothing and
# are left out. Every build runs before the runs, because make starts a run
# whose build has just finished after others that were waiting, and the
# longest runs must start first.
COVERAGE_TESTS := $(shell $(COVERAGE_SCRIPT) tests \
  $(foreach t,$(filter-out $(COVERAGE_LEFT_OUT),$(TESTS)),$(t)=$($(t).f)))
COVERAGE_TESTS := $(filter $(COVERAGE_TESTS),$(LONG_TESTS)) \
  $(filter-out $(LONG_TESTS),$(COVERAGE_TESTS))

$(foreach t,$(COVERAGE_TESTS), \
  $(eval $(COVERAGE_DIR)/run/$(t).result: $(call bench_build,$(COVERAGE_DIR),$(t))/sim))
endif

$(COVERAGE_DIR)/runtime/sim:
	$(call runtime_recipe,$(COVERAGE_FLAGS))

# the cover points are added where the bench holds lup_top
$(COVERAGE_DIR)/obj/%/sim: | $(COVERAGE_DIR)/runtime/sim
	$(call bench_recipe,$(COVERAGE_FLAGS) $$($(COVERAGE_SCRIPT) bind $(call bench_list,$*)), \
	  $(COVERAGE_DIR)/runtime)

run_coverage = $(call bench_build,$(COVERAGE_DIR),$(1))/sim +seed=$($(1).seed) \
  +verilator+seed+$($(1).seed) $(if $($(1).random),+verilator+rand+reset+2) $($(1).args) \
  +verilator+coverage+file+$(TEST_DIR)/$(1).dat

$(COVERAGE_DIR)/run/%.result: runner = run_coverage
$(COVERAGE_DIR)/run/%.result:
	$(test_recipe)

# The universe of a build, which names every point of its RTL so that a unit
# without a test counts as missed, is the coverage file of the first test
# whose file list names the build's list. Verilator writes every point of the
# model, hit or not, and such a bench holds the whole build, so no build of
# the design alone is needed. The lines and branches of a universe count the
# tests whose file lists define the same package constants, and its cover
# points count only the tests of its own build. A build without such a test
# gets the name of a file that does not exist, and the report fails on it.
COVERAGE_UNIVERSES = $(foreach pair,$(shell $(COVERAGE_SCRIPT) universes \
    --builds $(foreach build,$(BUILDS),rtl/lup_$(build).f) \
    --lists $(foreach t,$(COVERAGE_TESTS),$(t)=$($(t).f))), \
  $(firstword $(subst =, ,$(pair)))=$(COVERAGE_DIR)/run/$(word 2,$(subst =, ,$(pair))).dat)

# The report takes every test of the list with its file list, names the tests
# it ran and those left out, and fails on a test that holds RTL, is not left
# out and has no passing result, whatever step lost it, and on a name left out
# that is not in the list.
coverage:
	@start=$$(date +%s); status=0; \
	rm -rf $(COVERAGE_DIR) && mkdir -p $(COVERAGE_DIR)/run; \
	$(MAKE) --no-print-directory -k -j$(JOBS) TEST_DIR=$(COVERAGE_DIR)/run \
	  COVERAGE_SCOPE=$(COVERAGE_SCOPE) coverage-builds || status=1; \
	$(MAKE) --no-print-directory -k -j$(JOBS) TEST_DIR=$(COVERAGE_DIR)/run \
	  COVERAGE_SCOPE=$(COVERAGE_SCOPE) TEST_TIMEOUT=$(COVERAGE_TIMEOUT) coverage-results || status=1; \
	$(COVERAGE_SCRIPT) report --dir $(COVERAGE_DIR) \
	  --universes $(COVERAGE_UNIVERSES) \
	  --lists $(foreach t,$(TESTS),$(t)=$($(t).f)) --known-issues $(KNOWN_ISSUES) \
	  --left-out $(COVERAGE_LEFT_OUT) \
	  --threshold $(COVERAGE_MIN) $(if $(COVERAGE_REQUIRE_COVER),--require-cover) || status=1; \
	echo "$(if $(filter full,$(COVERAGE_SCOPE)),coverage-full,coverage) took" \
	  "$$(($$(date +%s) - start)) s, report in $(COVERAGE_DIR)/report.txt"; \
	exit $$status

# every test of the list, outside CI
coverage-full:
	@$(MAKE) --no-print-directory COVERAGE_SCOPE=full coverage

# the builds of the longest runs start first, in the order of their runs
coverage-builds: $(foreach t,$(filter $(COVERAGE_TESTS),$(LONG_TESTS)), \
    $(call bench_build,$(COVERAGE_DIR),$(t))/sim) \
  $(sort $(foreach t,$(COVERAGE_TESTS),$(call bench_build,$(COVERAGE_DIR),$(t))/sim))

coverage-results: $(addprefix $(COVERAGE_DIR)/run/,$(addsuffix .result,$(COVERAGE_TESTS)))

# CPU time of every check as one table: each test of the list alone in the
# simulator, and the records that the last make coverage, make mutants and make
# formal left beside their results in the build folder (.ci/run leaves all of
# them). A missing record fails the table. Outside CI.
.PHONY: cpu-times
CPU_DIR := $(BUILD_DIR)/cpu

cpu-times:
	@rm -rf $(CPU_DIR) && mkdir -p $(CPU_DIR)/test
	@echo "each test alone in the simulator, log in $(CPU_DIR)/tests.log"
	@$(MAKE) --no-print-directory -k -j$(JOBS) TEST_DIR=$(CPU_DIR)/test \
	  $(addprefix $(CPU_DIR)/test/,$(addsuffix .result,$(TEST_ORDER))) > $(CPU_DIR)/tests.log 2>&1 || true
	@python3 dv/cpu_times.py --build $(BUILD_DIR) --tests $(ALL_TESTS) \
	  --ci-tests $(filter-out $(TEST_FULL_ONLY),$(TESTS)) $(KNOWN_ISSUES) \
	  --coverage-tests $(COVERAGE_TESTS) --mutants dv/mutants/mutants.tsv \
	  --proofs dv/formal/proofs.txt | tee $(CPU_DIR)/table.rst
