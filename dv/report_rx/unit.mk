# ==========================================================================
# unit.mk : report parser, software queue and report FIFO unit test
# ==========================================================================

UNIT_TESTS += test-report_rx

.PHONY: test-report_rx

REPORT_RX_DIR   := $(BUILD)/report_rx
REPORT_RX_BIN   := $(REPORT_RX_DIR)/obj/Vtb_report_rx
REPORT_RX_SEEDS ?= 1 2 3
REPORT_RX_SRC   := dv/report_rx/report_rx.vlt \
                   $(shell cat rtl/common/common.f) \
                   rtl/core/jsn_pkg.sv \
                   $(shell cat rtl/core/report_rx.f) \
                   dv/report_rx/tb_report_rx.sv \
                   dv/formal/formal.vlt dv/formal/jsn_formal_report_fifo.sv

# The testbench's C++ is some 29 MB, and its build at Verilator's default
# -Os did not finish within an hour on a loaded machine, so it is built at
# -O1 and -O0.
$(REPORT_RX_BIN): $(COVERAGE_STAMP) $(REPORT_RX_SRC) rtl/common/common.f rtl/core/report_rx.f
	@mkdir -p $(REPORT_RX_DIR)
	@echo "verilator tb_report_rx, log in $(REPORT_RX_DIR)/build.log"
	@$(VERILATOR) --binary --timing -Wall --assert -j 2 $(VERILATOR_COVERAGE) --top-module tb_report_rx \
	  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	  -Mdir $(REPORT_RX_DIR)/obj dv/report_rx/report_rx.vlt \
	  -f rtl/common/common.f rtl/core/jsn_pkg.sv -f rtl/core/report_rx.f \
	  dv/report_rx/tb_report_rx.sv dv/formal/formal.vlt dv/formal/jsn_formal_report_fifo.sv \
	  > $(REPORT_RX_DIR)/build.log 2>&1 || \
	  { tail -n 30 $(REPORT_RX_DIR)/build.log; echo "FAIL report_rx_build: build error"; exit 1; }

# Every test prints its own verdict, tagged here with the seed. A seed that
# stops early, prints an assertion or error message or misses its summary
# line fails as a whole.
CASES_test-report_rx := $(addprefix seed,$(REPORT_RX_SEEDS))

test-report_rx: $(REPORT_RX_BIN)
	$(call check_case,test-report_rx)
	@status=0; \
	for seed in $(patsubst seed%,%,$(call pick_cases,$(CASES_test-report_rx))); do \
	  log=$(REPORT_RX_DIR)/seed$$seed.log; \
	  $(REPORT_RX_BIN) +SEED=$$seed $(call coverage_file,report_rx-seed$$seed) > $$log 2>&1; code=$$?; \
	  grep -E '^(PASS|FAIL) ' $$log | sed "s/\$$/ (seed $$seed)/"; \
	  grep -q '^FAIL ' $$log && status=1; \
	  if [ $$code -ne 0 ] || grep -q -E '%Error|Assertion failed' $$log || \
	     ! grep -q -E '^tb_report_rx: [0-9]+ passed, 0 failed' $$log; then \
	    grep -E '%Error|Assertion failed|^ERROR' $$log | head -n 5 | sed "s/^/[seed $$seed] /"; \
	    echo "FAIL report_rx_seed$$seed: run incomplete or with errors, see $$log"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status

# Lint and elaboration of the report units alone, under a wrapper top in
# the full-size configuration. Not part of the test target.
.PHONY: lint-report_rx

lint-report_rx:
	@mkdir -p $(REPORT_RX_DIR)
	@$(VERILATOR) --lint-only -Wall --top-module lint_report_rx rtl/lint.vlt \
	  -f rtl/common/common.f rtl/core/jsn_pkg.sv -f rtl/core/report_rx.f \
	  dv/report_rx/lint_report_rx.sv && echo "PASS report_rx_lint_verilator" || \
	  { echo "FAIL report_rx_lint_verilator"; exit 1; }
	@$(SLANG) --top lint_report_rx -f rtl/common/common.f rtl/core/jsn_pkg.sv \
	  -f rtl/core/report_rx.f dv/report_rx/lint_report_rx.sv --error-limit 50 \
	  > $(REPORT_RX_DIR)/slang.log 2>&1 && echo "PASS report_rx_lint_slang" || \
	  { cat $(REPORT_RX_DIR)/slang.log; echo "FAIL report_rx_lint_slang"; exit 1; }
	@$(YOSYS) -q -l $(REPORT_RX_DIR)/elab.log -c dv/report_rx/elab_report_rx.tcl \
	  > /dev/null 2>&1 && echo "PASS report_rx_elab" || \
	  { tail -n 20 $(REPORT_RX_DIR)/elab.log; echo "FAIL report_rx_elab"; exit 1; }
