# ==========================================================================
# unit.mk : GF(2^8) multiplier and parity accumulator unit tests
# ==========================================================================

BUILD ?= build

PARITY_DIR    := $(BUILD)/parity
PARITY_BIN    := $(PARITY_DIR)/obj/Vtb_parity
GF_MUL_BIN    := $(PARITY_DIR)/gf_mul/Vtb_gf_mul
PARITY_SEEDS  ?= 1 2
PARITY_SMALL_SEEDS ?= 3
PARITY_SMALL_BIN := $(PARITY_DIR)/obj_small/Vtb_parity
PARITY_GROUPS ?= 60
PARITY_PY     := $(if $(wildcard $(BUILD)/venv/bin/python),$(BUILD)/venv/bin/python,python3)
PARITY_RTL    := rtl/core/jsn_pkg.sv \
                 $(shell cat rtl/common/common.f) \
                 $(shell cat rtl/core/parity.f)

PARITY_VERILATOR = $(VERILATOR) --binary --timing -Wall --assert -j 2 --timescale 1ns/1ps $(VERILATOR_COVERAGE)

UNIT_TESTS += test-parity

.PHONY: test-parity lint-parity gates-gf-mul

$(GF_MUL_BIN): $(COVERAGE_STAMP) rtl/core/jsn_gf_mul.sv dv/parity/tb_gf_mul.sv
	@mkdir -p $(PARITY_DIR)
	@$(PARITY_VERILATOR) --top-module tb_gf_mul -Mdir $(PARITY_DIR)/gf_mul \
	  rtl/core/jsn_gf_mul.sv dv/parity/tb_gf_mul.sv > $(PARITY_DIR)/gf_mul_build.log 2>&1 || \
	  { tail -n 20 $(PARITY_DIR)/gf_mul_build.log; echo "FAIL tb_gf_mul: build error"; exit 1; }

# $(1) object folder, $(2) log suffix, $(3) extra Verilator arguments
define parity_build
	@mkdir -p $(PARITY_DIR)
	@echo "verilator tb_parity$(2), log in $(PARITY_DIR)/build$(2).log"
	@$(PARITY_VERILATOR) --top-module tb_parity -Mdir $(1) $(3) rtl/lint.vlt \
	  rtl/core/jsn_pkg.sv -f rtl/common/common.f -f rtl/core/parity.f \
	  dv/parity/tb_parity.sv > $(PARITY_DIR)/build$(2).log 2>&1 || \
	  { tail -n 30 $(PARITY_DIR)/build$(2).log; echo "FAIL tb_parity$(2): build error"; exit 1; }
endef

$(PARITY_BIN): $(COVERAGE_STAMP) $(PARITY_RTL) rtl/common/common.f rtl/core/parity.f dv/parity/tb_parity.sv
	$(call parity_build,$(PARITY_DIR)/obj,,)

# Reduced size, four contexts
$(PARITY_SMALL_BIN): $(COVERAGE_STAMP) $(PARITY_RTL) rtl/common/common.f rtl/core/parity.f dv/parity/tb_parity.sv
	$(call parity_build,$(PARITY_DIR)/obj_small,_small,-DTB_SMALL)

# Verilator -Wall and slang on the unit at full size, and through the
# testbench at the reduced size
lint-parity:
	@mkdir -p $(PARITY_DIR)
	@if $(VERILATOR) --lint-only -Wall --top-module jsn_parity rtl/lint.vlt rtl/core/jsn_pkg.sv \
	    -f rtl/common/common.f -f rtl/core/parity.f > $(PARITY_DIR)/lint_verilator.log 2>&1 && \
	  $(VERILATOR) --lint-only -Wall --timing --top-module tb_parity -DTB_SMALL rtl/lint.vlt \
	    rtl/core/jsn_pkg.sv -f rtl/common/common.f -f rtl/core/parity.f dv/parity/tb_parity.sv \
	    >> $(PARITY_DIR)/lint_verilator.log 2>&1; \
	then echo "PASS lint-parity-verilator"; \
	else echo "FAIL lint-parity-verilator: see $(PARITY_DIR)/lint_verilator.log"; exit 1; fi
	@if $(SLANG) --top jsn_parity rtl/core/jsn_pkg.sv -f rtl/common/common.f -f rtl/core/parity.f \
	    > $(PARITY_DIR)/lint_slang.log 2>&1 && \
	  $(SLANG) --top tb_parity -DTB_SMALL rtl/core/jsn_pkg.sv -f rtl/common/common.f \
	    -f rtl/core/parity.f dv/parity/tb_parity.sv >> $(PARITY_DIR)/lint_slang.log 2>&1 && \
	  ! grep -q 'warning:' $(PARITY_DIR)/lint_slang.log; \
	then echo "PASS lint-parity-slang"; \
	else echo "FAIL lint-parity-slang: see $(PARITY_DIR)/lint_slang.log"; exit 1; fi

# Products and table checked by galois, the table's definition by reedsolo,
# then one tb_parity run per seed with its dump checked by reedsolo. A seed
# passes with the testbench PASS line and no assertion or error message.
define parity_gf_mul
	if $(GF_MUL_BIN) +DUMP=$(PARITY_DIR)/gf_mul.txt $(call coverage_file,parity-gf_mul) \
	    > $(PARITY_DIR)/gf_mul.log 2>&1; then \
	  $(PARITY_PY) dv/parity/check_gf_mul.py $(PARITY_DIR)/gf_mul.txt || status=1; \
	else echo "FAIL gf-mul-galois: tb_gf_mul stopped, see $(PARITY_DIR)/gf_mul.log"; status=1; fi;
endef

define parity_coeff
	$(PARITY_PY) dv/parity/gen_coeff.py --check || status=1; \
	$(PARITY_PY) dv/parity/check_coeff.py || status=1;
endef

CASES_test-parity := lint gf_mul coeff $(addprefix seed,$(PARITY_SEEDS)) \
                     $(addprefix small-seed,$(PARITY_SMALL_SEEDS))
PARITY_PICK       := $(patsubst seed%,%,$(call pick_cases,$(addprefix seed,$(PARITY_SEEDS))))
PARITY_SMALL_PICK := $(patsubst small-seed%,%,$(call pick_cases,$(addprefix small-seed,$(PARITY_SMALL_SEEDS))))

test-parity: $(if $(call pick_cases,gf_mul),$(GF_MUL_BIN)) $(if $(PARITY_PICK),$(PARITY_BIN)) \
             $(if $(PARITY_SMALL_PICK),$(PARITY_SMALL_BIN))
	$(call check_case,test-parity)
	@status=0; \
	$(if $(call pick_cases,lint),$(MAKE) --no-print-directory BUILD=$(BUILD) lint-parity || status=1;) \
	$(if $(call pick_cases,gf_mul),$(parity_gf_mul)) \
	$(if $(call pick_cases,coeff),$(parity_coeff)) \
	for run in $(foreach seed,$(PARITY_PICK),obj:$(seed)) \
	           $(foreach seed,$(PARITY_SMALL_PICK),obj_small:$(seed)); do \
	  build=$${run%%:*}; seed=$${run##*:}; name="$$build seed $$seed"; \
	  log=$(PARITY_DIR)/$$build.seed$$seed.log; dump=$(PARITY_DIR)/$$build.seed$$seed.txt; \
	  $(PARITY_DIR)/$$build/Vtb_parity +SEED=$$seed +DUMP=$$dump +verilator+seed+$$seed \
	    $(call coverage_file,parity-$$build-seed$$seed) > $$log 2>&1; \
	  code=$$?; \
	  grep -E '^(phase|throughput|cover|ERROR)' $$log | sed "s/^/[$$name] /"; \
	  if [ $$code -ne 0 ] || ! grep -q '^PASS tb_parity$$' $$log || \
	     grep -q -E '%Error|%Warning|Assertion failed|^ERROR' $$log; then \
	    grep -E '%Error|FAIL|ERROR' $$log | head -n 5 | sed "s/^/[$$name] /"; \
	    echo "FAIL tb_parity $$name (see $$log)"; status=1; \
	  else \
	    echo "PASS tb_parity $$name"; \
	  fi; \
	  $(PARITY_PY) dv/parity/check_parity.py $$dump --label " $$name" \
	    --min-groups $(PARITY_GROUPS) || status=1; \
	done; \
	exit $$status

# Gate counts of the multiplier, with and without ABC restructuring
gates-gf-mul:
	@mkdir -p $(PARITY_DIR)
	@for flags in "" "-noabc"; do \
	  TMPDIR=/tmp $(YOSYS) -q -p "read_slang rtl/core/jsn_gf_mul.sv; synth -top jsn_gf_mul -flatten $$flags; tee -o $(PARITY_DIR)/gf_mul_stat$$flags.txt stat" \
	    > /dev/null || { echo "FAIL gates-gf-mul: yosys synth $$flags"; exit 1; }; \
	  echo "synth $$flags:"; grep -E '\$$_' $(PARITY_DIR)/gf_mul_stat$$flags.txt; \
	done
