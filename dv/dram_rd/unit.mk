# ==========================================================================
# unit.mk : read engine unit test
# ==========================================================================

BUILD ?= build

DRAM_RD_DIR   := $(BUILD)/dram_rd
DRAM_RD_BIN   := $(DRAM_RD_DIR)/obj/Vtb_dram_rd
DRAM_RD_SEEDS ?= 1 2 3
DRAM_RD_SRC   := dv/dram_rd/dram_rd.vlt \
                 $(shell cat rtl/common/common.f) \
                 rtl/core/jsn_pkg.sv \
                 $(shell cat rtl/core/dram_rd.f) \
                 dv/dram_rd/tb_dram_rd.sv dv/formal/formal.vlt dv/formal/jsn_formal_dram_rd.sv

UNIT_TESTS += test-dram_rd

.PHONY: test-dram_rd

$(DRAM_RD_BIN): $(COVERAGE_STAMP) $(DRAM_RD_SRC) rtl/common/common.f rtl/core/dram_rd.f
	@mkdir -p $(DRAM_RD_DIR)
	verilator --binary --timing -Wall --assert -O2 -j 2 $(VERILATOR_COVERAGE) \
	  --top-module tb_dram_rd -Mdir $(DRAM_RD_DIR)/obj \
	  -f rtl/common/common.f rtl/core/jsn_pkg.sv -f rtl/core/dram_rd.f \
	  dv/dram_rd/dram_rd.vlt dv/dram_rd/tb_dram_rd.sv dv/formal/formal.vlt dv/formal/jsn_formal_dram_rd.sv

# One run per seed. A run passes when it ends with no FAIL line, no
# assertion message and the summary line with zero failures. The known
# failures below and the bound order property (formal_dram_rd_order) print
# FAIL lines of their own, of which the first of each is passed on for the
# known-failure list and judged there.
CASES_test-dram_rd := $(addprefix seed,$(DRAM_RD_SEEDS))
DRAM_RD_KNOWN      := split_fetch_ahead|short_retx_both_ports|long_retx_skew

test-dram_rd: $(DRAM_RD_BIN)
	$(call check_case,test-dram_rd)
	@status=0; \
	for seed in $(patsubst seed%,%,$(call pick_cases,$(CASES_test-dram_rd))); do \
	  log=$(DRAM_RD_DIR)/seed$$seed.log; \
	  $(DRAM_RD_BIN) +seed=$$seed $(call coverage_file,dram_rd-seed$$seed) > $$log 2>&1; code=$$?; \
	  grep -E '^(PASS|FAIL) |^  ' $$log | sed "s/^/[seed $$seed] /"; \
	  for name in $$(echo "$(DRAM_RD_KNOWN)" | tr '|' ' '); do \
	    grep -m 1 -E "^FAIL $$name" $$log | sed 's/^FAIL /FAIL dram_rd_/'; \
	  done; \
	  known=$$(grep -c -E '^FAIL ($(DRAM_RD_KNOWN)):' $$log); \
	  grep -m 1 -E '^FAIL formal_dram_rd_order' $$log; \
	  if [ $$code -ne 0 ] || grep -v -E '^FAIL ($(DRAM_RD_KNOWN)|formal_dram_rd_order)' $$log \
	       | grep -q -E '^FAIL |%Error|%Warning|Assertion failed' \
	     || ! grep -q -E "^tb_dram_rd: [0-9]+ passed, $$known failed" $$log; then \
	    echo "FAIL tb_dram_rd seed $$seed (see $$log)"; status=1; \
	  else \
	    echo "PASS tb_dram_rd seed $$seed"; \
	  fi; \
	done; \
	exit $$status
