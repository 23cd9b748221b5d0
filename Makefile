# Winterthur-TSN build and test

SHELL := /bin/bash
.DEFAULT_GOAL := ci
.DELETE_ON_ERROR:

# Tools and run settings
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
BUILD_DIR ?= build
JOBS ?= $(shell nproc)
SIM_SEED ?=
SIM_BUILD_JOBS ?= 1
TESTS ?=

# Cache the C++ compiles of Verilator builds when ccache is there, in one
# cache shared by every build folder
export OBJCACHE ?= $(shell command -v ccache)
export CCACHE_DIR ?= $(CURDIR)/build/ccache

RTL_TOP := wts_top
BUILDS := full layout
RTL_WAIVERS := rtl/lint_waivers.vlt
DV_WAIVERS := dv/lint_waivers.vlt
RTL_HEADERS := $(wildcard rtl/include/*.vh)
COVERAGE ?= 0
SIM_DIR := $(BUILD_DIR)/$(if $(filter 1,$(COVERAGE)),sim-coverage,sim)
RESULT_DIR := $(BUILD_DIR)/test
ELAB_DIR := $(BUILD_DIR)/elab

# Every build takes its top-level parameters from its own file list
# (rtl/wts_full.f, rtl/wts_layout.f). Verilator, slang and read_slang all
# accept -G inside a -f file. A testbench top has no such parameters, so
# simulation builds read rtl/wts_rtl.f instead, which holds only the sources.

.PHONY: ci lint elab test test-long test-builds sim-results clean FORCE
.PHONY: $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

# Run every check even when an earlier one fails. The tests run once, in the
# coverage builds, with JOBS jobs. The other checks run beside them one at a
# time on CI_CHECK_JOBS jobs, each into its own log under build/ci, which is
# printed when the tests are done so that the two outputs do not mix.
CI_CHECKS := lint elab formal checker-faults mutants
CI_CHECK_JOBS ?= 1
CI_DIR := $(BUILD_DIR)/ci

ci:
	@mkdir -p $(CI_DIR)
	@rm -f $(CI_DIR)/*.status
	@start=$$(date +%s); \
	( for step in $(CI_CHECKS); do \
	    step_start=$$(date +%s); \
	    echo "ci: $$step started, log $(CI_DIR)/$$step.log"; \
	    $(MAKE) --no-print-directory -k $$step JOBS=$(CI_CHECK_JOBS) > $(CI_DIR)/$$step.log 2>&1; \
	    code=$$?; \
	    echo $$code > $(CI_DIR)/$$step.status; \
	    echo "ci: $$step $$( ((code == 0)) && echo passed || echo failed) after $$(( $$(date +%s) - step_start )) s"; \
	  done ) & \
	checks=$$!; \
	$(MAKE) --no-print-directory -k coverage; \
	echo $$? > $(CI_DIR)/coverage.status; \
	echo "ci: tests with coverage done after $$(( $$(date +%s) - start )) s"; \
	wait $$checks; \
	status=0; \
	for step in $(CI_CHECKS); do \
	  echo "ci: output of make $$step"; \
	  cat $(CI_DIR)/$$step.log; \
	done; \
	for step in coverage $(CI_CHECKS); do \
	  code=$$(cat $(CI_DIR)/$$step.status 2>/dev/null || echo 1); \
	  ((code == 0)) || status=1; \
	  echo "ci: $$step $$( ((code == 0)) && echo passed || echo failed)"; \
	done; \
	echo "ci: $$( ((status == 0)) && echo passed || echo failed) after $$(( $$(date +%s) - start )) s"; \
	exit $$status

# ---------------------------------------------------------------------------
# Lint

lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	@echo "lint: verilator -Wall, $* build"
	$(VERILATOR) --lint-only -Wall $(RTL_WAIVERS) -f rtl/wts_$*.f --top-module $(RTL_TOP)
	@echo "lint: slang -Wextra, $* build"
	$(SLANG) -q -Wextra -Werror -f rtl/wts_$*.f --top $(RTL_TOP)
	@echo "lint: $* build clean"

# ---------------------------------------------------------------------------
# Elaboration checks
#
# proc turns every incompletely assigned combinational signal into a $dlatch,
# and the design has no intended latch, so any latch cell fails. check -assert
# fails on logic loops, undriven used nets and conflicting drivers. Yosys runs
# with TMPDIR=/tmp because its ABC hangs on a long temporary path.

ELAB_SCRIPT = read_slang -f rtl/wts_$*.f --top $(RTL_TOP); \
  hierarchy -check -top $(RTL_TOP); \
  proc; \
  flatten; \
  opt_clean; \
  select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr; \
  check -assert

elab: $(addprefix elab-,$(BUILDS)) share-check

# Fail when a module on the shared-netlist list of hierarchical synthesis
# declares a parameter, because its copies would then differ
.PHONY: share-check
share-check:
	@tclsh syn/share_list.tcl $(filter %.v,$(call file_list,rtl/wts_rtl.f))

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(ELAB_DIR)
	@echo "elab: yosys read_slang, proc, flatten, latch and net checks, $* build (log $(ELAB_DIR)/$*.log)"
	@TMPDIR=/tmp $(YOSYS) -q -l $(ELAB_DIR)/$*.log -p '$(ELAB_SCRIPT)' \
	  || { grep -E 'ERROR|Warning|Latch inferred|found logic loop|conflicting|no driver' $(ELAB_DIR)/$*.log | head -n 40; \
	       echo "elab: $* build failed"; exit 1; }
	@echo "elab: $* build clean"

# ---------------------------------------------------------------------------
# Simulation tests
#
# Each dv/**/tests.mk registers tests:
#   WTS_TESTS += NAME
#   NAME_TOP   := testbench top module
#   NAME_SRCS  := sources, compiled in this order
#   NAME_ARGS  := run-time plusargs (optional)
#   NAME_TIME_LIMIT := wall-clock limit in seconds (optional, 600 by default)
#   NAME_FLAGS := extra Verilator flags such as -D or -G (optional)
#   NAME_BUILD := build shared with other tests of the same TOP, SRCS and
#                 FLAGS (optional, defaults to NAME)
# A build goes to $(SIM_DIR)/BUILD and a run to $(RESULT_DIR)/NAME.log.

WTS_TESTS :=
include $(wildcard dv/*/tests.mk dv/*/*/tests.mk dv/*/*/*/tests.mk)
include dv/mutants/mutants.mk
include dv/formal/formal.mk
include $(wildcard dv/top/system/linerate.mk syn/synth.mk syn/pnr.mk syn/netlist.mk)

DUPLICATE_TESTS := $(shell printf '%s\n' $(WTS_TESTS) | sort | uniq -d)
ifneq ($(DUPLICATE_TESTS),)
$(error test names registered twice: $(DUPLICATE_TESTS))
endif

# Warnings stay fatal. RTL warnings are waived one by one in
# rtl/lint_waivers.vlt, and dv/lint_waivers.vlt relaxes the style rules
# that do not apply to testbench code. +verilator+rand+reset+2 at run time
# needs --x-initial unique to randomize the initial state.
# --output-groups 0 keeps every generated C++ file separate, because by
# default Verilator concatenates them into one file per build job, and a
# whole-design build then compiles as a single file for more than half an
# hour.
SIM_FLAGS := --binary --timing --assert -Wall \
  --x-assign unique --x-initial unique \
  --output-groups 0 \
  +incdir+rtl/include \
  $(RTL_WAIVERS) $(DV_WAIVERS)

# COVERAGE=1 adds line, branch and cover point coverage to every simulation
# build, and each run then writes coverage.dat into its output folder. These
# builds go to their own folder, so make test and make coverage do not
# rebuild each other's. The scope file keeps the testbench and the checkers
# uninstrumented, while their cover points are still collected.
COVERAGE_FLAGS ?= --coverage-line --coverage-user
ifeq ($(COVERAGE),1)
SIM_FLAGS += $(COVERAGE_FLAGS) dv/coverage/scope.vlt
endif

test_build = $(or $($(1)_BUILD),$(1))

# C++ optimization of each build. Unit benches run for seconds, so they build
# at -O0. A build whose tests simulate long sets NAME_OPT on the test that
# declares it. SIM_OPT_ALL sets every build, for runs that compile far more
# than they simulate. scripts/sim_build.mk compiles the long initial processes
# of a testbench at -O0 in every build, because Verilator inlines a bench's
# tasks into coroutines of up to 80,000 lines, which GCC takes a quarter of an
# hour to compile at -O1 or -Os.
SIM_OPT ?= -O0
SIM_OPT_ALL ?=
sim_opt = $(or $(SIM_OPT_ALL),$($(1)_OPT),$(SIM_OPT))

# Files a build depends on: its sources, with options dropped and the files
# named in -f command files added, two levels deep
file_list = $(filter-out -% +%,$(if $(1),$(shell cat $(1))))
list_files = $(filter %.f,$(1))
sim_depends = $(filter-out -% +%,$(1)) \
  $(call file_list,$(call list_files,$(1))) \
  $(call file_list,$(call list_files,$(call file_list,$(call list_files,$(1)))))
sim_options = $(SIM_FLAGS) $($(1)_FLAGS) --top-module $($(1)_TOP) \
  -MAKEFLAGS OPT_FAST=$(call sim_opt,$(1)) -MAKEFLAGS OPT_GLOBAL=$(call sim_opt,$(1)) \
  -MAKEFLAGS --file=$(CURDIR)/scripts/sim_build.mk \
  --Mdir $(SIM_DIR)/$(call test_build,$(1)) -o sim $($(1)_SRCS)

# Build rule for one simulation build, from its first test, which prints its
# wall and CPU time. The command file is rewritten only when the options change, so a change of
# flags or sources rebuilds. SIM_BUILD_JOBS sets the C++ compile jobs of each
# build and does not force a rebuild. A failed build leaves no binary, which its tests
# then report as a failure instead of stopping the run.
define SIM_BUILD_RULE
$(SIM_DIR)/$(1)/command: FORCE
	@mkdir -p $$(@D)
	@echo '$(call sim_options,$(2))' | cmp -s - $$@ || echo '$(call sim_options,$(2))' > $$@

$(SIM_DIR)/$(1)/sim: $(SIM_DIR)/$(1)/command $(call sim_depends,$($(2)_SRCS)) $(RTL_HEADERS) $(RTL_WAIVERS) $(DV_WAIVERS) \
  scripts/sim_build.mk
	@echo "build: $(1) ($($(2)_TOP))"
	@rm -f $$@
	@TIMEFORMAT='%0R %0U %0S'; \
	  { time $(VERILATOR) --build-jobs $(SIM_BUILD_JOBS) $(call sim_options,$(2)) > $(SIM_DIR)/$(1)/build.log 2>&1; } \
	    2> $(SIM_DIR)/$(1)/time \
	  && read real user kernel < $(SIM_DIR)/$(1)/time \
	  && echo "build: $(1) done ($$$$real s, $$$$((user + kernel)) s of CPU)" \
	  || { grep -E '%(Error|Warning)' $(SIM_DIR)/$(1)/build.log | head -n 20; \
	       echo "build: $(1) failed, log $(SIM_DIR)/$(1)/build.log"; rm -f $$@; }
endef

# Seed of the random initial values of one run. SIM_SEED sets it for every
# test. Without it, each whole-switch test draws its own from its name, and the
# other tests take 1.
sim_seed = $(or $(SIM_SEED),$(if $(filter $(TOP_BUILD),$(call test_build,$(1))),name,1))

define SIM_TEST_RULE
$(RESULT_DIR)/$(1).result: $(SIM_DIR)/$(call test_build,$(1))/sim FORCE
	@mkdir -p $(RESULT_DIR)
	@$(if $($(1)_TIME_LIMIT),WTS_TEST_TIME_LIMIT=$($(1)_TIME_LIMIT)) scripts/run_test $(1) $(SIM_DIR)/$(call test_build,$(1))/sim $(RESULT_DIR) $(call sim_seed,$(1)) $($(1)_ARGS)
endef

# Declare each build once, from the first test that names it and has a top
SIM_BUILDS :=
$(foreach t,$(WTS_TESTS),\
  $(if $(or $(filter $(call test_build,$(t)),$(SIM_BUILDS)),$(if $($(t)_TOP),,none)),,\
    $(eval SIM_BUILDS += $(call test_build,$(t)))\
    $(eval $(call SIM_BUILD_RULE,$(call test_build,$(t)),$(t)))))
$(foreach t,$(WTS_TESTS),$(eval $(call SIM_TEST_RULE,$(t))))

# Select the tests to run. A test with NAME_LONG := 1 repeats a check that
# shorter tests make, at length, so make test leaves it out and make
# test-long runs it.
comma := ,
LONG_TESTS := $(foreach t,$(WTS_TESTS),$(if $($(t)_LONG),$(t)))
SELECTED := $(if $(TESTS),$(subst $(comma), ,$(TESTS)),$(filter-out $(LONG_TESTS),$(WTS_TESTS)))

# Start the tests with the longest time limits first, so that on few cores the
# run does not end on one long test. Make starts ready targets in this order,
# and the whole-switch build, which the first of them need, starts first.
SELECTED := $(shell printf '%s\n' $(foreach t,$(SELECTED),$(or $($(t)_TIME_LIMIT),600):$(t)) \
  | sort -s -t : -k 1,1nr | cut -d : -f 2)
UNKNOWN_TESTS := $(filter-out $(WTS_TESTS),$(SELECTED))

test:
ifneq ($(UNKNOWN_TESTS),)
	@echo "test: unknown test $(UNKNOWN_TESTS)"; exit 1
endif
	@echo "test: running $(words $(SELECTED)) tests with $(JOBS) jobs"
	@rm -f $(addprefix $(RESULT_DIR)/,$(addsuffix .result,$(SELECTED)) $(addsuffix .time,$(SELECTED)))
	@$(MAKE) --no-print-directory -k -j$(JOBS) sim-results TESTS='$(TESTS)'; \
	  scripts/test_summary $(RESULT_DIR) $(SELECTED)

sim-results: $(addprefix $(RESULT_DIR)/,$(addsuffix .result,$(SELECTED)))

# Print each registered test with its build, for the mutant runner
test-builds:
	@$(foreach t,$(WTS_TESTS),echo "$(t) $(call test_build,$(t))";)

test-long:
	@$(MAKE) --no-print-directory test TESTS='$(subst $(eval) ,$(comma),$(strip $(LONG_TESTS)))'

test-%:
	@$(MAKE) --no-print-directory test TESTS=$*

# ---------------------------------------------------------------------------
# Coverage
#
# coverage runs the selected tests with COVERAGE=1, then merges and reports.
# coverage-report only merges and reports, after a run that already had
# COVERAGE=1. Both fail when the RTL or one of its units is below 90% of its
# lines or branches, and when a cover point of the test plan is never hit.

COVERAGE_DIR := $(BUILD_DIR)/coverage

.PHONY: coverage coverage-report

coverage:
	@status=0; \
	$(MAKE) --no-print-directory test COVERAGE=1 TESTS='$(TESTS)' || status=1; \
	$(MAKE) --no-print-directory coverage-report TESTS='$(TESTS)' || status=1; \
	exit $$status

coverage-report:
	@echo "coverage: merging $(words $(SELECTED)) tests from $(RESULT_DIR) into $(COVERAGE_DIR)"
	@scripts/coverage $(COVERAGE_DIR) $(RESULT_DIR) $(SELECTED)

FORCE:

clean:
	rm -rf $(BUILD_DIR)
