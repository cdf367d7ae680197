# ==========================================================================
# unit.mk : port guard lint and unit test
# ==========================================================================

UNIT_TESTS += test-port_guard

.PHONY: test-port_guard lint-port_guard

PORT_GUARD_DIR   := $(BUILD)/port_guard
PORT_GUARD_BIN   := $(PORT_GUARD_DIR)/obj/Vtb_port_guard
PORT_GUARD_SEEDS ?= 1 2 3
PORT_GUARD_SRC   := rtl/lint.vlt dv/port_guard/port_guard.vlt rtl/core/jsn_pkg.sv \
                    $(shell cat rtl/common/common.f) \
                    $(shell cat rtl/core/port_guard.f) \
                    dv/port_guard/tb_port_guard.sv

$(PORT_GUARD_BIN): $(COVERAGE_STAMP) $(PORT_GUARD_SRC) rtl/common/common.f rtl/core/port_guard.f
	@mkdir -p $(PORT_GUARD_DIR)
	@$(VERILATOR) --binary --timing -Wall --assert -j 2 --timescale 1ns/1ps $(VERILATOR_COVERAGE) \
	  --top-module tb_port_guard -Mdir $(PORT_GUARD_DIR)/obj \
	  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
	  rtl/lint.vlt dv/port_guard/port_guard.vlt rtl/core/jsn_pkg.sv \
	  -f rtl/common/common.f -f rtl/core/port_guard.f \
	  dv/port_guard/tb_port_guard.sv > $(PORT_GUARD_DIR)/build.log 2>&1 || \
	  { tail -n 30 $(PORT_GUARD_DIR)/build.log; echo "FAIL port_guard_build: see $(PORT_GUARD_DIR)/build.log"; exit 1; }

# The guard alone, with its own warnings apart from those of the top level
lint-port_guard:
	@mkdir -p $(PORT_GUARD_DIR)
	@if $(VERILATOR) --lint-only -Wall --top-module jsn_port_guard rtl/lint.vlt \
	     rtl/core/jsn_pkg.sv -f rtl/common/common.f -f rtl/core/port_guard.f \
	     > $(PORT_GUARD_DIR)/lint_verilator.log 2>&1; then \
	  echo "PASS port_guard_lint_verilator"; \
	else \
	  echo "FAIL port_guard_lint_verilator: see $(PORT_GUARD_DIR)/lint_verilator.log"; exit 1; \
	fi
	@if $(SLANG) --top jsn_port_guard rtl/core/jsn_pkg.sv -f rtl/common/common.f \
	     -f rtl/core/port_guard.f > $(PORT_GUARD_DIR)/lint_slang.log 2>&1; then \
	  echo "PASS port_guard_lint_slang"; \
	else \
	  echo "FAIL port_guard_lint_slang: see $(PORT_GUARD_DIR)/lint_slang.log"; exit 1; \
	fi

# A seed passes with its summary line, zero failures and no assertion
# message. The test lines carry the seed.
CASES_test-port_guard := $(addprefix seed,$(PORT_GUARD_SEEDS))

test-port_guard: lint-port_guard $(PORT_GUARD_BIN)
	$(call check_case,test-port_guard)
	@status=0; \
	for seed in $(patsubst seed%,%,$(call pick_cases,$(CASES_test-port_guard))); do \
	  log=$(PORT_GUARD_DIR)/seed$$seed.log; \
	  $(PORT_GUARD_BIN) +seed=$$seed $(call coverage_file,port_guard-seed$$seed) > $$log 2>&1; code=$$?; \
	  grep -E '^(PASS|FAIL) ' $$log | sed "s/$$/ (seed $$seed)/"; \
	  grep -E '^cover ' $$log | sed "s/^/[seed $$seed] /"; \
	  if [ $$code -ne 0 ] || grep -q -E '%Error|%Warning|Assertion failed|^FAIL ' $$log \
	     || ! grep -q -E '^tb_port_guard: [0-9]+ passed, 0 failed' $$log; then \
	    grep -E '%Error|Assertion failed' $$log | head -n 5 | sed "s/^/[seed $$seed] /"; \
	    echo "FAIL port_guard_seed$$seed: see $$log"; status=1; \
	  fi; \
	done; \
	exit $$status

# Deliberate test bugs, run by hand because the twelve builds take minutes
.PHONY: mutants-port_guard
mutants-port_guard:
	@dv/port_guard/mutants.sh $(BUILD)
