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
  if [[ ! -x $(STATS_BUILD)/$$build/Vtb_stats ]]; then \
    echo "FAIL stats-$$name: not built"; failed=1; \
  elif ! timeout 600 $(STATS_BUILD)/$$build/Vtb_stats $$args > $$log 2>&1; then \
    echo "FAIL stats-$$name: simulation error, see $$log"; failed=1; \
  elif ! grep -q "^PASS " $$log || grep -q "^FAIL \|%Error\|Assertion failed" $$log; then \
    echo "FAIL stats-$$name: $$(grep -m1 '^FAIL \|%Error' $$log)"; failed=1; \
  else \
    echo "PASS stats-$$name"; \
  fi;
endef

comma := ,

test-stats:
	@failed=0; \
	mkdir -p $(STATS_BUILD); \
	if ! $(STATS_VERILATOR) -Mdir $(STATS_BUILD)/full $(STATS_SOURCES) \
	    > $(STATS_BUILD)/full.build.log 2>&1; then \
	  echo "FAIL stats: build error, see $(STATS_BUILD)/full.build.log"; failed=1; \
	fi; \
	if ! $(STATS_VERILATOR) +define+TB_CFG_SMALL -Mdir $(STATS_BUILD)/small \
	    $(STATS_SOURCES) > $(STATS_BUILD)/small.build.log 2>&1; then \
	  echo "FAIL stats: small build error, see $(STATS_BUILD)/small.build.log"; failed=1; \
	fi; \
	$(foreach run,$(STATS_RUNS),$(call stats_run,$(run))) \
	exit $$failed
