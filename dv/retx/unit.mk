# ==========================================================================
# unit.mk : retransmit scheduler unit tests
# ==========================================================================

UNIT_TESTS += test-retx

.PHONY: test-retx

RETX_BUILD := $(BUILD)/retx

RETX_SOURCES = dv/retx/retx.vlt -f rtl/common/common.f rtl/core/jsn_pkg.sv -f rtl/core/retx.f \
               dv/retx/jsn_retx_ref_pkg.sv dv/retx/tb_retx.sv dv/formal/formal.vlt \
               dv/formal/jsn_formal_retx_close.sv

RETX_VERILATOR = $(VERILATOR) --binary --timing -Wall --assert -j 2 --timescale 1ns/1ps $(VERILATOR_COVERAGE) \
                 -Idv/retx -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# Runs of tb_retx: name, then plusargs (commas stand for spaces). Every run
# starts from a random initial state of flops and RAMs.
RETX_RUNS := \
  wrap:+TEST=wrap,+SEED=1 \
  words:+TEST=words,+SEED=2 \
  notdeparted:+TEST=notdeparted,+SEED=3 \
  echo:+TEST=echo,+SEED=4 \
  twopath:+TEST=twopath,+SEED=5 \
  leftring:+TEST=leftring,+SEED=6 \
  eventfull:+TEST=eventfull,+SEED=7 \
  ackorder:+TEST=ackorder,+SEED=8 \
  ackbeyond:+TEST=ackbeyond,+SEED=9 \
  probes:+TEST=probes,+SEED=10 \
  probeorder:+TEST=probeorder,+SEED=27 \
  latency:+TEST=latency,+SEED=11 \
  pair:+TEST=pair,+SEED=29 \
  meet:+TEST=meet,+SEED=30 \
  edge:+TEST=edge,+SEED=12 \
  rate:+TEST=rate,+SEED=14 \
  present:+TEST=present,+SEED=15 \
  lateanswer:+TEST=lateanswer,+SEED=16 \
  pathcommit:+TEST=pathcommit,+SEED=17 \
  seqfirst:+TEST=seqfirst,+SEED=18 \
  seqwaitheld:+TEST=seqwaitheld,+SEED=24 \
  passedevent:+TEST=passedevent,+SEED=19 \
  commitselect:+TEST=commitselect,+SEED=20 \
  stampreuse:+TEST=stampreuse,+SEED=24 \
  waitread:+TEST=waitread,+SEED=25 \
  seqwait:+TEST=seqwait,+SEED=26 \
  segmentbound:+TEST=segmentbound,+SEED=28 \
  reset:+TEST=reset,+SEED=13,+CYCLES=40000 \
  random-1:+TEST=random,+SEED=21,+CYCLES=60000 \
  random-2:+TEST=random,+SEED=22,+CYCLES=60000 \
  random-3:+TEST=random,+SEED=23,+CYCLES=60000

define retx_run
  name=$(word 1,$(subst :, ,$(1))); \
  args="$(subst $(comma), ,$(word 2,$(subst :, ,$(1)))) +verilator+rand+reset+2"; \
  args="$$args $(call coverage_file,retx-$$name)"; \
  log=$(RETX_BUILD)/$$name.log; \
  if ! timeout 900 $(RETX_BUILD)/Vtb_retx $$args > $$log 2>&1; then \
    echo "FAIL retx-$$name: simulation error, see $$log"; failed=1; \
  elif ! grep -q "^PASS " $$log || grep -q "^FAIL \|%Error\|Assertion failed" $$log; then \
    echo "FAIL retx-$$name: $$(grep -m1 '^FAIL \|%Error' $$log)"; failed=1; \
  else \
    echo "PASS retx-$$name"; \
  fi;
endef

comma := ,

RETX_BIN  := $(RETX_BUILD)/Vtb_retx
RETX_DEPS := $(COVERAGE_STAMP) dv/retx/retx.vlt rtl/common/common.f rtl/core/retx.f \
             $(shell cat rtl/common/common.f rtl/core/retx.f) rtl/core/jsn_pkg.sv \
             dv/retx/jsn_retx_ref_pkg.sv dv/retx/tb_retx.sv dv/retx/tb_retx_tests.svh \
             dv/formal/jsn_formal_retx_close.sv

CASES_test-retx := $(foreach run,$(RETX_RUNS),$(word 1,$(subst :, ,$(run))))

# A failed build leaves no binary of an earlier one to run
$(RETX_BIN): $(RETX_DEPS)
	@mkdir -p $(RETX_BUILD)
	@rm -f $@
	@$(RETX_VERILATOR) -Mdir $(RETX_BUILD) --top-module tb_retx $(RETX_SOURCES) \
	  > $(RETX_BUILD)/build.log 2>&1 || \
	  { echo "FAIL retx: build error, see $(RETX_BUILD)/build.log"; exit 1; }

test-retx: $(RETX_BIN)
	$(call check_case,test-retx)
	@failed=0; \
	$(foreach run,$(call pick_runs,$(RETX_RUNS)),$(call retx_run,$(run))) \
	exit $$failed
