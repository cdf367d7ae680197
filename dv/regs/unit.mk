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

REGS_DEPS := $(COVERAGE_STAMP) $(REGS_VLT) rtl/common/common.f rtl/core/regs.f \
             $(shell cat rtl/common/common.f rtl/core/regs.f) rtl/core/jsn_pkg.sv dv/formal/formal.vlt \
             dv/formal/jsn_formal_events.sv dv/formal/jsn_formal_regs.sv

# Cases: name, top module, seed. The full case is tb_regs built with the
# full-size configuration.
REGS_RUNS := small:tb_regs:1 full:tb_regs:2 timebase:tb_timebase:3
CASES_test-regs := small full timebase header

REGS_PICK := $(foreach run,$(REGS_RUNS),$(if $(call pick_cases,$(word 1,$(subst :, ,$(run)))),$(run)))

# $(1) name, $(2) top module, $(3) extra flags. A failed build leaves no
# binary of an earlier one to run.
define regs_build
	@mkdir -p $(REGS_DIR)
	@rm -f $@
	@$(VERILATOR) $(REGS_VFLAGS) $(3) -Mdir $(REGS_DIR)/$(1) --top-module $(2) \
	  $(REGS_VLT) $(REGS_FILES) dv/regs/$(2).sv > $(REGS_DIR)/$(1).build.log 2>&1 || \
	  { echo "FAIL regs_$(1)_build: see $(REGS_DIR)/$(1).build.log"; exit 1; }
endef

$(REGS_DIR)/small/Vtb_regs: $(REGS_DEPS) dv/regs/tb_regs.sv
	$(call regs_build,small,tb_regs,)

$(REGS_DIR)/full/Vtb_regs: $(REGS_DEPS) dv/regs/tb_regs.sv
	$(call regs_build,full,tb_regs,+define+TB_CFG_FULL)

$(REGS_DIR)/timebase/Vtb_timebase: $(REGS_DEPS) dv/regs/tb_timebase.sv
	$(call regs_build,timebase,tb_timebase,)

# Run one testbench: name, top module, seed
define regs_run
  $(REGS_DIR)/$(1)/V$(2) +verilator+rand+reset+2 +verilator+seed+$(3) +SEED=$(3) \
    +HEADER=$(REGS_DIR)/header_values.txt $(call coverage_file,regs-$(1)) > $(REGS_DIR)/$(1).log 2>&1; \
  rc=$$?; \
  grep -E '^(PASS|FAIL) ' $(REGS_DIR)/$(1).log; \
  if [[ $$rc -ne 0 ]] || ! grep -q '^PASS ' $(REGS_DIR)/$(1).log || \
      grep -q '^FAIL ' $(REGS_DIR)/$(1).log; then \
    if ! grep -q '^FAIL ' $(REGS_DIR)/$(1).log; then \
      echo "FAIL regs_$(1): simulation stopped with status $$rc, see $(REGS_DIR)/$(1).log"; \
    fi; \
    status=1; \
  fi;
endef

.PHONY: test-regs

# The header values are read by tb_regs, so every case compiles the header
test-regs: $(foreach run,$(REGS_PICK),$(REGS_DIR)/$(word 1,$(subst :, ,$(run)))/V$(word 2,$(subst :, ,$(run))))
	$(call check_case,test-regs)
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
	$(foreach run,$(REGS_PICK),$(call regs_run,$(word 1,$(subst :, ,$(run))),$(word 2,$(subst :, ,$(run))),$(word 3,$(subst :, ,$(run))))) \
	exit $$status
