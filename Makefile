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

include $(sort $(wildcard dv/*/unit.mk))
-include model/model.mk
-include syn/synth.mk

.PHONY: all ci lint lint-verilator lint-slang test elab setup mutants clean

all: lint test elab

# The test command of the README, run by .ci/run
ci: lint test elab mutants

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

TEST_JOBS ?= 4

# Unit and top-level tests run side by side, each into its own log, and the
# logs are printed in order once all have ended.
test:
	@mkdir -p $(BUILD)/logs
	@rm -f $(BUILD)/logs/*.log
	@printf '%s\n' $(UNIT_TESTS) | xargs -P $(TEST_JOBS) -I{} sh -c \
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

mutants:
	dv/mutants/run.sh

# --------------------------------------------------------------------------
# Python packages used by the checkers
# --------------------------------------------------------------------------

setup:
	$(PYTHON) -m venv $(BUILD)/venv
	$(BUILD)/venv/bin/pip install --no-cache-dir -q -r dv/requirements.txt

clean:
	rm -rf $(BUILD)

$(shell mkdir -p $(BUILD))
