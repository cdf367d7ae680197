# ==========================================================================
# unit.mk : framer and template RAM unit test
# ==========================================================================

BUILD ?= build

FRAMER_DIR   := $(BUILD)/framer
FRAMER_BIN   := $(FRAMER_DIR)/obj/Vtb_framer
FRAMER_SEEDS ?= 1 2 3
FRAMER_PY    := $(if $(wildcard $(BUILD)/venv/bin/python),$(BUILD)/venv/bin/python,python3)
FRAMER_SRC   := dv/framer/framer.vlt \
                $(shell cat rtl/common/common.f) \
                rtl/core/jsn_pkg.sv \
                $(shell cat rtl/core/framer.f) \
                dv/framer/tb_framer.sv

UNIT_TESTS += test-framer

.PHONY: test-framer

$(FRAMER_BIN): $(COVERAGE_STAMP) $(FRAMER_SRC) rtl/common/common.f rtl/core/framer.f
	@mkdir -p $(FRAMER_DIR)
	verilator --binary --timing -Wall --assert -O2 -j 2 $(VERILATOR_COVERAGE) \
	  --x-assign unique --x-initial unique \
	  --top-module tb_framer -Mdir $(FRAMER_DIR)/obj \
	  -f rtl/common/common.f rtl/core/jsn_pkg.sv -f rtl/core/framer.f \
	  dv/framer/framer.vlt dv/framer/tb_framer.sv

# One run per seed from a random initial state, each with its pcap files
# checked by scapy and its parity frames by reedsolo. A run passes when it
# ends with no FAIL line, no assertion message and the summary line with zero
# failures. The scapy check reports NOTRUN when scapy is missing, and the
# reedsolo check fails when reedsolo is missing.
CASES_test-framer := $(addprefix seed,$(FRAMER_SEEDS))

test-framer: $(FRAMER_BIN)
	$(call check_case,test-framer)
	@status=0; \
	for seed in $(patsubst seed%,%,$(call pick_cases,$(CASES_test-framer))); do \
	  dir=$(FRAMER_DIR)/seed$$seed; mkdir -p $$dir; log=$$dir/sim.log; \
	  $(FRAMER_BIN) +seed=$$seed +PCAP_DIR=$$dir +verilator+rand+reset+2 +verilator+seed+$$seed \
	    $(call coverage_file,framer-seed$$seed) \
	    > $$log 2>&1; code=$$?; \
	  grep -E '^(PASS|FAIL) |^  ' $$log | sed "s/^/[seed $$seed] /"; \
	  if [ $$code -ne 0 ] || grep -q -E '^FAIL |%Error|%Warning|Assertion failed' $$log \
	     || ! grep -q -E '^tb_framer: [0-9]+ passed, 0 failed' $$log; then \
	    echo "FAIL tb_framer seed $$seed (see $$log)"; status=1; \
	  else \
	    echo "PASS tb_framer seed $$seed"; \
	  fi; \
	  $(FRAMER_PY) dv/framer/check_pcap.py --label "framer-scapy seed $$seed" $$dir || status=1; \
	  $(FRAMER_PY) dv/framer/check_parity_frames.py --label "framer-parity-reedsolo seed $$seed" \
	    $$dir || status=1; \
	done; \
	exit $$status
