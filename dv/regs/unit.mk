# ==========================================================================
# unit.mk : register unit and time base tests
# ==========================================================================

UNIT_TESTS += test-regs

REGS_DIR   := $(BUILD)/regs
REGS_FILES := -f rtl/common/common.f rtl/core/jsn_pkg.sv -f rtl/core/regs.f \
              dv/formal/formal.vlt dv/formal/jsn_formal_events.sv dv/formal/jsn_formal_regs.sv
REGS_VLT   := dv/regs/regs.vlt

# The simulations take well under a second, so the C++ is built without
# optimization to save compile time.
REGS_VFLAGS := --binary --timing -Wall --assert --x-assign unique --x-initial unique $(VERILATOR_COVERAGE) \
               --timescale 1ns/1ps -j 2 \
               -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# Build and run one testbench: name, top module, extra flags, seed
define regs_run
  if ! $(VERILATOR) $(REGS_VFLAGS) $(3) -Mdir $(REGS_DIR)/$(1) --top-module $(2) \
      $(REGS_VLT) $(REGS_FILES) dv/regs/$(2).sv > $(REGS_DIR)/$(1).build.log 2>&1; then \
    echo "FAIL regs_$(1)_build: see $(REGS_DIR)/$(1).build.log"; \
    status=1; \
  else \
    $(REGS_DIR)/$(1)/V$(2) +verilator+rand+reset+2 +verilator+seed+$(4) +SEED=$(4) \
      +HEADER=$(REGS_DIR)/header_values.txt $(call coverage_file,regs-$(1)) > $(REGS_DIR)/$(1).log 2>&1; \
    rc=$$?; \
    grep -E '^(PASS|FAIL) ' $(REGS_DIR)/$(1).log; \
    if [[ $$rc -ne 0 ]] || ! grep -q '^PASS ' $(REGS_DIR)/$(1).log || \
        grep -q '^FAIL ' $(REGS_DIR)/$(1).log; then \
      if ! grep -q '^FAIL ' $(REGS_DIR)/$(1).log; then \
        echo "FAIL regs_$(1): simulation stopped with status $$rc, see $(REGS_DIR)/$(1).log"; \
      fi; \
      status=1; \
    fi; \
  fi;
endef

.PHONY: test-regs

test-regs:
	@mkdir -p $(REGS_DIR)
	@status=0; \
	rm -f $(REGS_DIR)/header_values.txt; \
	if cc -std=c11 -Wall -Werror -fsyntax-only -x c sw/jsn_regs.h && \
	    cc -std=c11 -Wall -Werror -Isw -o $(REGS_DIR)/header_dump dv/regs/header_dump.c && \
	    $(REGS_DIR)/header_dump > $(REGS_DIR)/header_values.txt; then \
	  echo "PASS regs_header_compile"; \
	else \
	  echo "FAIL regs_header_compile: jsn_regs.h or header_dump.c did not build and run"; \
	  status=1; \
	fi; \
	$(call regs_run,small,tb_regs,,1) \
	$(call regs_run,full,tb_regs,+define+TB_CFG_FULL,2) \
	$(call regs_run,timebase,tb_timebase,,3) \
	exit $$status
