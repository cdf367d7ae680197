# ==========================================================================
# unit.mk : ingest segmenter unit test
# ==========================================================================

UNIT_TESTS += test-ingest

.PHONY: test-ingest

INGEST_DIR   := $(BUILD)/ingest
INGEST_BIN   := $(INGEST_DIR)/obj/Vtb_ingest
INGEST_SEEDS ?= 1 2 3
INGEST_SRC   := dv/ingest/ingest.vlt \
                rtl/core/jsn_pkg.sv \
                $(shell cat rtl/common/common.f) \
                $(shell cat rtl/core/ingest.f) \
                dv/ingest/tb_ingest_pkg.sv \
                dv/ingest/tb_ingest.sv

$(INGEST_BIN): $(INGEST_SRC) rtl/common/common.f rtl/core/ingest.f
	@mkdir -p $(INGEST_DIR)
	@echo "verilator tb_ingest, log in $(INGEST_DIR)/build.log"
	@$(VERILATOR) --binary --timing -Wall --assert -j 2 --top-module tb_ingest \
	  -Mdir $(INGEST_DIR)/obj dv/ingest/ingest.vlt rtl/core/jsn_pkg.sv \
	  -f rtl/common/common.f -f rtl/core/ingest.f \
	  dv/ingest/tb_ingest_pkg.sv dv/ingest/tb_ingest.sv > $(INGEST_DIR)/build.log 2>&1 || \
	  { tail -n 30 $(INGEST_DIR)/build.log; echo "FAIL tb_ingest: build error"; exit 1; }

# Each seed passes only with its PASS line and no assertion or error message
test-ingest: $(INGEST_BIN)
	@status=0; \
	for seed in $(INGEST_SEEDS); do \
	  log=$(INGEST_DIR)/seed$$seed.log; \
	  $(INGEST_BIN) +SEED=$$seed > $$log 2>&1; code=$$?; \
	  grep -E '^(phase|throughput|cover|ERROR)' $$log | sed "s/^/[seed $$seed] /"; \
	  if [ $$code -ne 0 ] || ! grep -q '^PASS tb_ingest$$' $$log || \
	     grep -q -E '%Error|Assertion failed|^ERROR' $$log; then \
	    grep -E '%Error|FAIL' $$log | head -n 5 | sed "s/^/[seed $$seed] /"; \
	    status=1; \
	  fi; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS tb_ingest"; else echo "FAIL tb_ingest"; fi; \
	exit $$status
