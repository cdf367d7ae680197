# ==========================================================================
# unit.mk : path rate controller unit tests
# ==========================================================================

UNIT_TESTS += test-pathrate

.PHONY: test-pathrate

PATHRATE_BUILD := $(BUILD)/pathrate

PATHRATE_SOURCES = dv/pathrate/pathrate.vlt -f rtl/common/common.f rtl/core/jsn_pkg.sv \
                   -f rtl/core/pathrate.f dv/tlm/jsn_tlm_rate_pkg.sv dv/pathrate/tb_pathrate.sv

PATHRATE_VERILATOR = $(VERILATOR) --binary --timing -Wall --assert -j 2 --timescale 1ns/1ps $(VERILATOR_COVERAGE) \
                     --top-module tb_pathrate \
                     -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# Runs: build, name, then plusargs (commas stand for spaces). Every run
# starts from a random initial state of flops.
PATHRATE_RUNS := \
  full:loss:+TEST=loss,+SEED=1 \
  full:rtt:+TEST=rtt,+SEED=2 \
  full:holdoff:+TEST=holdoff,+SEED=3 \
  full:floor:+TEST=floor,+SEED=4 \
  full:ceiling:+TEST=ceiling,+SEED=5 \
  full:inverted:+TEST=inverted,+SEED=6 \
  full:noshift:+TEST=noshift,+SEED=7 \
  full:gain:+TEST=gain,+SEED=8 \
  full:ratewrite:+TEST=ratewrite,+SEED=9 \
  full:spacing:+TEST=spacing,+SEED=10 \
  full:bucket:+TEST=bucket,+SEED=11 \
  full:idle:+TEST=idle,+SEED=13 \
  full:reset:+TEST=reset,+SEED=12 \
  full:random-1:+TEST=random,+SEED=21,+CYCLES=40000 \
  full:random-2:+TEST=random,+SEED=22,+CYCLES=40000 \
  full:wrap:+TEST=wrap,+SEED=23,+CYCLES=40000 \
  full:charge:+TEST=charge,+SEED=24,+CYCLES=400000 \
  full:charge_late:+TEST=charge_late,+SEED=25,+CYCLES=400000 \
  small:random-small:+TEST=random,+SEED=31,+CYCLES=20000

define pathrate_run
  build=$(word 1,$(subst :, ,$(1))); \
  name=$(word 2,$(subst :, ,$(1))); \
  args="$(subst $(comma), ,$(word 3,$(subst :, ,$(1)))) +verilator+rand+reset+2"; \
  args="$$args $(call coverage_file,pathrate-$$name)"; \
  log=$(PATHRATE_BUILD)/$$name.log; \
  if ! timeout 600 $(PATHRATE_BUILD)/$$build/Vtb_pathrate $$args > $$log 2>&1; then \
    echo "FAIL pathrate-$$name: simulation error, see $$log"; failed=1; \
  elif ! grep -q "^PASS " $$log || grep -q "^FAIL \|%Error\|Assertion failed" $$log; then \
    echo "FAIL pathrate-$$name: $$(grep -m1 '^FAIL \|%Error' $$log)"; failed=1; \
  else \
    echo "PASS pathrate-$$name"; \
  fi;
endef

comma := ,

PATHRATE_DEPS := $(COVERAGE_STAMP) dv/pathrate/pathrate.vlt rtl/common/common.f rtl/core/pathrate.f \
               $(shell cat rtl/common/common.f rtl/core/pathrate.f) rtl/core/jsn_pkg.sv dv/tlm/jsn_tlm_rate_pkg.sv dv/pathrate/tb_pathrate.sv

CASES_test-pathrate := $(foreach run,$(PATHRATE_RUNS),$(word 2,$(subst :, ,$(run))))

PATHRATE_PICK   := $(foreach run,$(PATHRATE_RUNS),$(if $(call pick_cases,$(word 2,$(subst :, ,$(run)))),$(run)))
PATHRATE_BUILDS := $(sort $(foreach run,$(PATHRATE_PICK),$(word 1,$(subst :, ,$(run)))))

# $(1) build, $(2) extra Verilator arguments. A failed build leaves no
# binary of an earlier one to run.
define pathrate_build
	@mkdir -p $(PATHRATE_BUILD)
	@rm -f $@
	@$(PATHRATE_VERILATOR) $(2) -Mdir $(PATHRATE_BUILD)/$(1) $(PATHRATE_SOURCES) > $(PATHRATE_BUILD)/$(1).build.log 2>&1 || \
	  { echo "FAIL pathrate: $(1) build error, see $(PATHRATE_BUILD)/$(1).build.log"; exit 1; }
endef

$(PATHRATE_BUILD)/full/Vtb_pathrate: $(PATHRATE_DEPS)
	$(call pathrate_build,full,)

$(PATHRATE_BUILD)/small/Vtb_pathrate: $(PATHRATE_DEPS)
	$(call pathrate_build,small,+define+TB_CFG_SMALL)

test-pathrate: $(foreach build,$(PATHRATE_BUILDS),$(PATHRATE_BUILD)/$(build)/Vtb_pathrate)
	$(call check_case,test-pathrate)
	@failed=0; \
	$(foreach run,$(PATHRATE_PICK),$(call pathrate_run,$(run))) \
	exit $$failed
