# ==========================================================================
# unit.mk : statistics counter RAM unit tests
# ==========================================================================

UNIT_TESTS += test-stats

.PHONY: test-stats

STATS_BUILD := $(BUILD)/stats

STATS_SOURCES = dv/stats/stats.vlt -f rtl/common/common.f rtl/core/jsn_pkg.sv \
                -f rtl/core/stats.f dv/stats/tb_stats.sv

STATS_VERILATOR = $(VERILATOR) --binary --timing -Wall --assert -j 2 --timescale 1ns/1ps $(VERILATOR_COVERAGE) \
                  --top-module tb_stats \
                  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# Runs: build, name, then plusargs (commas stand for spaces). Every run
# starts from a random initial state of flops and RAMs, with the unit
# clocked through its own gate.
STATS_RUNS := \
  full:random-1:+TEST=random,+SEED=1,+CYCLES=40000 \
  full:random-2:+TEST=random,+SEED=2,+CYCLES=40000 \
  full:stress:+TEST=stress,+SEED=3,+CYCLES=40000 \
  full:meet:+TEST=meet,+SEED=4 \
  full:reset:+TEST=reset,+SEED=5 \
  full:wrap:+TEST=wrap,+SEED=6,+CYCLES=40000 \
  full:burst:+TEST=burst,+SEED=7 \
  small:random-small:+TEST=random,+SEED=11,+CYCLES=40000 \
  small:stress-small:+TEST=stress,+SEED=12,+CYCLES=40000 \
  small:meet-small:+TEST=meet,+SEED=13 \
  small:reset-small:+TEST=reset,+SEED=14 \
  small:wrap-small:+TEST=wrap,+SEED=15,+CYCLES=20000 \
  small:burst-small:+TEST=burst,+SEED=16

define stats_run
  build=$(word 1,$(subst :, ,$(1))); \
  name=$(word 2,$(subst :, ,$(1))); \
  args="$(subst $(comma), ,$(word 3,$(subst :, ,$(1)))) +verilator+rand+reset+2"; \
  args="$$args $(call coverage_file,stats-$$name)"; \
  log=$(STATS_BUILD)/$$name.log; \
  if ! timeout 600 $(STATS_BUILD)/$$build/Vtb_stats $$args > $$log 2>&1; then \
    echo "FAIL stats-$$name: simulation error, see $$log"; failed=1; \
  elif ! grep -q "^PASS " $$log || grep -q "^FAIL \|%Error\|Assertion failed" $$log; then \
    echo "FAIL stats-$$name: $$(grep -m1 '^FAIL \|%Error' $$log)"; failed=1; \
  else \
    echo "PASS stats-$$name"; \
  fi;
endef

comma := ,

STATS_DEPS := $(COVERAGE_STAMP) dv/stats/stats.vlt rtl/common/common.f rtl/core/stats.f \
               $(shell cat rtl/common/common.f rtl/core/stats.f) rtl/core/jsn_pkg.sv dv/stats/tb_stats.sv

CASES_test-stats := $(foreach run,$(STATS_RUNS),$(word 2,$(subst :, ,$(run))))

STATS_PICK   := $(foreach run,$(STATS_RUNS),$(if $(call pick_cases,$(word 2,$(subst :, ,$(run)))),$(run)))
STATS_BUILDS := $(sort $(foreach run,$(STATS_PICK),$(word 1,$(subst :, ,$(run)))))

# $(1) build, $(2) extra Verilator arguments. A failed build leaves no
# binary of an earlier one to run.
define stats_build
	@mkdir -p $(STATS_BUILD)
	@rm -f $@
	@$(STATS_VERILATOR) $(2) -Mdir $(STATS_BUILD)/$(1) $(STATS_SOURCES) > $(STATS_BUILD)/$(1).build.log 2>&1 || \
	  { echo "FAIL stats: $(1) build error, see $(STATS_BUILD)/$(1).build.log"; exit 1; }
endef

$(STATS_BUILD)/full/Vtb_stats: $(STATS_DEPS)
	$(call stats_build,full,)

$(STATS_BUILD)/small/Vtb_stats: $(STATS_DEPS)
	$(call stats_build,small,+define+TB_CFG_SMALL)

test-stats: $(foreach build,$(STATS_BUILDS),$(STATS_BUILD)/$(build)/Vtb_stats)
	$(call check_case,test-stats)
	@failed=0; \
	$(foreach run,$(STATS_PICK),$(call stats_run,$(run))) \
	exit $$failed
