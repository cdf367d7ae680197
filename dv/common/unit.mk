# ==========================================================================
# unit.mk : unit tests of the common building blocks
# ==========================================================================

UNIT_TESTS += test-common

.PHONY: test-common elab-common

COMMON_BUILD := $(BUILD)/common
COMMON_TESTS := tb_ram_sp tb_ram_1r1w tb_fifo tb_fifo_ram tb_csum_tree tb_clock_gate tb_reset_sync \
                tb_skid

# Testbenches run again on the IHP SG13G2 SRAM models
COMMON_MACRO_TESTS := tb_ram_sp tb_ram_1r1w tb_fifo_ram

COMMON_SRAM_DIR     = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
COMMON_STDCELL_LIB  = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib
COMMON_SRAM_SIM     = $(wildcard $(COMMON_SRAM_DIR)/RM_IHPSG13_1P_*_bm_bist.v) \
                      $(wildcard $(COMMON_SRAM_DIR)/RM_IHPSG13_2P_*_bm_bist.v) \
                      $(wildcard $(COMMON_SRAM_DIR)/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v)
COMMON_SRAM_CELLS   = $(filter-out %_behavioral.v %_ideal.v,$(wildcard $(COMMON_SRAM_DIR)/RM_IHPSG13_*.v))

# Simulations are short, so the C++ is built without optimization
COMMON_VERILATOR = $(VERILATOR) --binary --timing -Wall --assert -j 2 --timescale 1ns/1ps $(VERILATOR_COVERAGE) \
                   -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

COMMON_SRAM_FLAGS = -DJSN_SRAM_MACROS -DFUNCTIONAL dv/common/sram_models.vlt $(COMMON_SRAM_SIM)

# --------------------------------------------------------------------------
# One test: $(1) name, $(2) testbench module, $(3) extra Verilator arguments
# --------------------------------------------------------------------------

define common_test
  mkdir -p $(COMMON_BUILD)/$(1); \
  if ! $(COMMON_VERILATOR) -Mdir $(COMMON_BUILD)/$(1) --top-module $(2) $(3) \
      -f rtl/common/common.f dv/common/$(2).sv > $(COMMON_BUILD)/$(1)/build.log 2>&1; then \
    echo "FAIL $(1): build error, see $(COMMON_BUILD)/$(1)/build.log"; failed=1; \
  elif ! $(COMMON_BUILD)/$(1)/V$(2) $(call coverage_file,common-$(1)) \
      > $(COMMON_BUILD)/$(1)/run.log 2>&1; then \
    echo "FAIL $(1): simulation error, see $(COMMON_BUILD)/$(1)/run.log"; failed=1; \
  elif ! grep -q "^TEST PASSED $(2)$$" $(COMMON_BUILD)/$(1)/run.log; then \
    echo "FAIL $(1): no pass line in $(COMMON_BUILD)/$(1)/run.log"; failed=1; \
  else \
    echo "PASS $(1)"; \
  fi;
endef

# --------------------------------------------------------------------------
# Macro mapping elaborated by Yosys with the macros as blackboxes
# --------------------------------------------------------------------------

define common_elab
  mkdir -p $(COMMON_BUILD)/elab; \
  if $(YOSYS) -q -l $(COMMON_BUILD)/elab/yosys.log -p " \
      read_verilog -lib -DFUNCTIONAL $(COMMON_SRAM_CELLS); \
      read_liberty -lib $(COMMON_STDCELL_LIB); \
      read_slang -DJSN_SRAM_MACROS -f rtl/common/common.f dv/common/jsn_common_elab_top.sv \
        --top jsn_common_elab_top; \
      hierarchy -check -top jsn_common_elab_top; \
      proc; \
      opt_clean; \
      check -assert; \
      tee -q -o $(COMMON_BUILD)/elab/stat.txt stat" > /dev/null 2>&1; then \
    echo "PASS elab-common"; \
  else \
    echo "FAIL elab-common: see $(COMMON_BUILD)/elab/yosys.log"; failed=1; \
  fi;
endef

test-common:
	@failed=0; \
	$(foreach test,$(COMMON_TESTS),$(call common_test,$(test),$(test),)) \
	$(call common_test,tb_skid_through,tb_skid,-GFallThrough=1) \
	$(call common_test,tb_skid_idle,tb_skid,-GLoadIdle=1) \
	if [ -z "$(PDK_ROOT)" ] || [ ! -d "$(COMMON_SRAM_DIR)" ]; then \
	  for test in $(addsuffix _macro,$(COMMON_MACRO_TESTS)) elab-common; do \
	    echo "FAIL $$test: IHP SG13G2 SRAM models not found under PDK_ROOT"; \
	  done; \
	  failed=1; \
	else \
	  $(foreach test,$(COMMON_MACRO_TESTS),$(call common_test,$(test)_macro,$(test),$(COMMON_SRAM_FLAGS))) \
	  $(common_elab) \
	fi; \
	exit $$failed

elab-common:
	@failed=0; \
	$(common_elab) \
	exit $$failed
