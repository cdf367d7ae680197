# ==========================================================================
# Makefile : lint, test, elab, model and synthesis entry points
# ==========================================================================

SHELL       := /bin/bash
BUILD       ?= build
VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys
PYTHON      ?= python3
export TMPDIR := /tmp

TOP_F       := rtl/core/jsn_top.f
UNIT_TESTS  :=
NPROC       ?= $(shell nproc)

# Verilated C++ is compiled through ccache when it is installed. The cache
# lives in the build folder, and the mutant copies use the same one, so a
# copy that changes one RTL line compiles only the files of that change.
# The precompiled headers need the sloppiness below to be cached, and the
# header times are ignored because the headers are written just before
# their first use.
export OBJCACHE          ?= $(if $(shell command -v ccache 2> /dev/null),ccache)
export CCACHE_DIR        ?= $(abspath $(BUILD))/ccache
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime

# With COVERAGE=1 every testbench is built with line and user coverage and
# every run writes its own data file, so the tests of make test also give
# make coverage. Line points are placed in the RTL only (dv/coverage.vlt).
COVERAGE           ?= 0
COVERAGE_DIR       := $(BUILD)/coverage/runs
COVERAGE_OUT       := $(BUILD)/coverage
VERILATOR_COVERAGE := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user $(CURDIR)/dv/coverage.vlt)
coverage_file       = +verilator+coverage+file+$(COVERAGE_DIR)/$(1).dat

# A testbench is rebuilt when COVERAGE changes, because every binary depends
# on this file, which is rewritten only then. make ci sets COVERAGE for its
# targets and leaves the file alone.
COVERAGE_STAMP     := $(BUILD)/coverage.flag
ifneq ($(MAKECMDGOALS),ci)
$(shell mkdir -p $(BUILD); [[ "$$(cat $(COVERAGE_STAMP) 2>/dev/null)" == "$(COVERAGE)" ]] || \
  echo "$(COVERAGE)" > $(COVERAGE_STAMP))
endif

# --------------------------------------------------------------------------
# Single cases
# --------------------------------------------------------------------------

# make test-<unit> CASE=<name> runs one case of the unit and builds only the
# testbench it needs. Every unit.mk lists its cases in CASES_test-<unit>,
# and make cases-test-<unit> prints them in the order the unit runs them.
CASE ?=
pick_cases  = $(if $(CASE),$(filter $(CASE),$(1)),$(1))
pick_runs   = $(if $(CASE),$(filter $(CASE):%,$(1)),$(1))
check_case  = $(if $(CASE),$(if $(filter $(CASE),$(CASES_$(1))),,\
                @echo "ERROR $(1): no case $(CASE), the cases are $(CASES_$(1))"; exit 2))

cases-%:
	@echo $(CASES_$*)

include $(sort $(wildcard dv/*/unit.mk))
-include model/model.mk
-include syn/synth.mk
-include syn/pnr.mk
include dv/formal/formal.mk

.PHONY: all ci lint lint-verilator lint-slang test elab setup mutants coverage clean

all: lint test elab

# The test command of the README, run by .ci/run. The tests and coverage
# run in one lane, and lint, elab, formal and mutants in a second lane
# beside it on a share of the cores (CI_SIDE_JOBS), because the top-level
# build and test list take longest. Every target runs even after one has
# failed, into its own log, and the logs and the wall time of each target
# are printed once both lanes have ended. Every testbench is built with
# coverage, and CI_COVERAGE=0 leaves coverage out.
CI_COVERAGE  ?= 1
CI_SIDE_JOBS ?= $(shell echo $$(( ($(NPROC) + 1) / 2 )))
CI_LANE_TEST := test $(if $(filter 1,$(CI_COVERAGE)),coverage)
CI_LANE_SIDE := lint elab formal mutants
CI_TARGETS   := $(CI_LANE_TEST) $(CI_LANE_SIDE)

define ci_lane
  for target in $(1); do \
    start=$$(date +%s); \
    $(MAKE) --no-print-directory $$target COVERAGE=$(CI_COVERAGE) COVERAGE_REUSE=1 $(2) \
      > $(BUILD)/ci/$$target.log 2>&1 < /dev/null || echo $$target >> $(BUILD)/ci_failed.txt; \
    echo "$$target $$(( $$(date +%s) - start ))" >> $(BUILD)/ci_times.txt; \
    echo "=== make $$target ended after $$(( $$(date +%s) - start )) s"; \
  done
endef

ci:
	@mkdir -p $(BUILD)/ci; rm -f $(BUILD)/ci_times.txt $(BUILD)/ci_failed.txt; \
	if [[ -n "$(OBJCACHE)" ]]; then $(OBJCACHE) --zero-stats > /dev/null; fi; \
	start=$$(date +%s); \
	( $(call ci_lane,$(CI_LANE_TEST),) ) & \
	( $(call ci_lane,$(CI_LANE_SIDE),MUTANT_JOBS=$(CI_SIDE_JOBS) FORMAL_JOBS=$(CI_SIDE_JOBS)) ) & \
	wait; \
	for target in $(CI_TARGETS); do echo "=== make $$target"; cat $(BUILD)/ci/$$target.log; done; \
	echo "=== wall time per target on $(NPROC) cores, two lanes side by side"; \
	for target in $(CI_TARGETS); do grep "^$$target " $(BUILD)/ci_times.txt; done | \
	  awk '{ printf "%-10s %6d s\n", $$1, $$2 }'; \
	printf "%-10s %6d s\n" total $$(( $$(date +%s) - start )); \
	if [[ -n "$(OBJCACHE)" ]]; then echo "=== compiler cache"; $(OBJCACHE) --show-stats; \
	else echo "=== compiler cache: ccache not installed, every build compiled in full"; fi; \
	if [[ -s $(BUILD)/ci_failed.txt ]]; then echo "FAIL ci: $$(sort $(BUILD)/ci_failed.txt | xargs)"; exit 1; fi; \
	echo "PASS ci"

# --------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on both shipped configurations
# --------------------------------------------------------------------------

LINT_TOPS := jsn_top jsn_lint_small

lint: lint-verilator lint-slang

lint-verilator:
	@for top in $(LINT_TOPS); do \
	  echo "verilator -Wall --lint-only $$top"; \
	  $(VERILATOR) --lint-only -Wall --top-module $$top \
	    rtl/lint.vlt -f $(TOP_F) dv/lint/jsn_lint_small.sv || exit 1; \
	done
	@echo "PASS lint-verilator"

lint-slang:
	@for top in $(LINT_TOPS); do \
	  $(SLANG) --top $$top -f $(TOP_F) dv/lint/jsn_lint_small.sv --error-limit 50 || exit 1; \
	done
	@echo "PASS lint-slang"

# --------------------------------------------------------------------------
# Tests: every unit.mk adds its target to UNIT_TESTS
# --------------------------------------------------------------------------

TEST_JOBS ?= $(NPROC)

# Unit and top-level tests run side by side, each into its own log, and the
# logs are printed in order once all have ended. The top level starts first
# because it takes longest.
test:
	@mkdir -p $(BUILD)/logs $(COVERAGE_DIR)
	@rm -f $(BUILD)/logs/*.log $(COVERAGE_DIR)/*.dat
	@printf '%s\n' $(filter test-top,$(UNIT_TESTS)) $(filter-out test-top,$(UNIT_TESTS)) | \
	  xargs -P $(TEST_JOBS) -I{} sh -c \
	  '$(MAKE) --no-print-directory {} > $(BUILD)/logs/{}.log 2>&1; echo $$? > $(BUILD)/logs/{}.rc'
	@for t in $(UNIT_TESTS); do \
	  cat $(BUILD)/logs/$$t.log; \
	  rc=$$(cat $(BUILD)/logs/$$t.rc); \
	  if [[ $$rc -ne 0 ]] && ! grep -q '^FAIL ' $(BUILD)/logs/$$t.log; then \
	    echo "FAIL $$t: target stopped with status $$rc before reporting a test"; fi; \
	done 2>&1 | tee $(BUILD)/test.log
	@dv/summary.sh $(BUILD)/test.log dv/tests/cases/known_failures.txt

# --------------------------------------------------------------------------
# Elaboration checks with Yosys
# --------------------------------------------------------------------------

elab:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/elab.log -c syn/elab.tcl
	@echo "PASS elab"

# --------------------------------------------------------------------------
# Mutants: the rows of dv/mutants/mutants.tsv (deliberate test bugs)
# --------------------------------------------------------------------------

# The rows run side by side, each on its own copy and build. The copies are
# built with coverage when COVERAGE is set, as in make ci, because their C++
# then differs from that of make test in the mutated files only.
MUTANT_JOBS ?= $(NPROC)

mutants:
	MUTANT_WORK=$(abspath $(BUILD))/mutants MUTANT_VENV=$(abspath $(BUILD))/venv \
	  MUTANT_JOBS=$(MUTANT_JOBS) MUTANT_COVERAGE=$(COVERAGE) dv/mutants/run.sh

# --------------------------------------------------------------------------
# Coverage: RTL lines and branches and the test plan's cover points
# --------------------------------------------------------------------------

# Merges the data files of the last make test, which it runs first unless
# called from make ci. Exclusions are listed in dv/coverage_exclusions.tsv
# and section 7 of doc/verification.rst.
COVERAGE_MINIMUM ?= 90

coverage: $(if $(filter 1,$(COVERAGE_REUSE)),,test)
	@[[ "$(COVERAGE)" == 1 ]] || \
	  { echo "FAIL coverage: run as make coverage COVERAGE=1 BUILD=build_cov"; exit 1; }
	@ls $(COVERAGE_DIR)/*.dat > /dev/null 2>&1 || \
	  { echo "FAIL coverage: no data files in $(COVERAGE_DIR), run make test first"; exit 1; }
	@rm -rf $(COVERAGE_OUT)/annotated $(COVERAGE_OUT)/merged.dat
	@verilator_coverage --write $(COVERAGE_OUT)/merged.dat $(COVERAGE_DIR)/*.dat && \
	  verilator_coverage --write-info $(COVERAGE_OUT)/coverage.info $(COVERAGE_OUT)/merged.dat && \
	  verilator_coverage --annotate $(COVERAGE_OUT)/annotated --annotate-min 1 \
	    $(COVERAGE_OUT)/merged.dat > /dev/null || \
	  { echo "FAIL coverage: verilator_coverage could not merge $(COVERAGE_DIR)"; exit 1; }
	@$(PYTHON) dv/coverage.py $(COVERAGE_OUT)/merged.dat --exclusions dv/coverage_exclusions.tsv \
	  --document doc/verification.rst --cover-file dv/top/jsn_tb_cover.sv \
	  --unhit $(COVERAGE_OUT)/unhit.txt --minimum $(COVERAGE_MINIMUM) | tee $(COVERAGE_OUT)/coverage.log; \
	  exit $${PIPESTATUS[0]}

# --------------------------------------------------------------------------
# Python packages used by the checkers
# --------------------------------------------------------------------------

setup:
	$(PYTHON) -m venv $(BUILD)/venv
	$(BUILD)/venv/bin/pip install --no-cache-dir -q -r dv/requirements.txt

clean:
	rm -rf $(BUILD)

$(shell mkdir -p $(BUILD) $(COVERAGE_DIR))
