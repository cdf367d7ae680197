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
  if [[ ! -x $(PATHRATE_BUILD)/$$build/Vtb_pathrate ]]; then \
    echo "FAIL pathrate-$$name: not built"; failed=1; \
  elif ! timeout 600 $(PATHRATE_BUILD)/$$build/Vtb_pathrate $$args > $$log 2>&1; then \
    echo "FAIL pathrate-$$name: simulation error, see $$log"; failed=1; \
  elif ! grep -q "^PASS " $$log || grep -q "^FAIL \|%Error\|Assertion failed" $$log; then \
    echo "FAIL pathrate-$$name: $$(grep -m1 '^FAIL \|%Error' $$log)"; failed=1; \
  else \
    echo "PASS pathrate-$$name"; \
  fi;
endef

comma := ,

test-pathrate:
	@failed=0; \
	mkdir -p $(PATHRATE_BUILD); \
	if ! $(PATHRATE_VERILATOR) -Mdir $(PATHRATE_BUILD)/full $(PATHRATE_SOURCES) \
	    > $(PATHRATE_BUILD)/full.build.log 2>&1; then \
	  echo "FAIL pathrate: build error, see $(PATHRATE_BUILD)/full.build.log"; failed=1; \
	fi; \
	if ! $(PATHRATE_VERILATOR) +define+TB_CFG_SMALL -Mdir $(PATHRATE_BUILD)/small \
	    $(PATHRATE_SOURCES) > $(PATHRATE_BUILD)/small.build.log 2>&1; then \
	  echo "FAIL pathrate: small build error, see $(PATHRATE_BUILD)/small.build.log"; failed=1; \
	fi; \
	$(foreach run,$(PATHRATE_RUNS),$(call pathrate_run,$(run))) \
	exit $$failed
