# ==========================================================================
# unit.mk : buffer manager unit tests
# ==========================================================================

UNIT_TESTS += test-bufmgr

.PHONY: test-bufmgr

BUFMGR_BUILD := $(BUILD)/bufmgr

BUFMGR_SOURCES = dv/bufmgr/bufmgr.vlt -f rtl/common/common.f rtl/core/jsn_pkg.sv -f rtl/core/bufmgr.f \
                 dv/formal/formal.vlt dv/formal/jsn_formal_inflight.sv dv/formal/jsn_formal_arb.sv \
                 dv/formal/jsn_formal_bufmgr.sv

# Simulations are short, so the C++ is built without optimization
BUFMGR_VERILATOR = $(VERILATOR) --binary --timing -Wall --assert -j 2 --timescale 1ns/1ps $(VERILATOR_COVERAGE) \
                   -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# Runs of tb_bufmgr: name, then plusargs (commas stand for spaces). Every
# run starts from a random initial state of flops and RAMs.
BUFMGR_RUNS := \
  directed:+TEST=directed,+SEED=11,+verilator+rand+reset+2,+verilator+seed+11 \
  ack-commits:+TEST=ack_commits,+SEED=12,+RING=4,+verilator+rand+reset+2,+verilator+seed+12 \
  segment-bound:+TEST=segment_bound,+SEED=13,+RING=4,+verilator+rand+reset+2,+verilator+seed+13 \
  random-1:+TEST=random,+SEED=1,+verilator+rand+reset+2,+verilator+seed+1 \
  random-2:+TEST=random,+SEED=2,+ERRORS=10,+verilator+rand+reset+2,+verilator+seed+2 \
  random-3:+TEST=random,+SEED=3,+TICKDIV=32,+RETENTION=64,+verilator+rand+reset+2,+verilator+seed+3 \
  random-4:+TEST=random,+SEED=4,+RESETS=2,+verilator+rand+reset+2,+verilator+seed+4 \
  random-5:+TEST=random,+SEED=5,+TICKDIV=16,+RETENTION=192,+CYCLES=30000,+verilator+rand+reset+2,+verilator+seed+5 \
  random-6:+TEST=random,+SEED=6,+LOAD=1,+verilator+rand+reset+2,+verilator+seed+6 \
  random-7:+TEST=random,+SEED=7,+IDLE=3,+ERRORS=25,+verilator+rand+reset+2,+verilator+seed+7 \
  random-8:+TEST=random,+SEED=8,+IDLE=6,+ERRORS=40,+verilator+rand+reset+2,+verilator+seed+8 \
  random-9:+TEST=random,+SEED=9,+ERRORS=40,+verilator+rand+reset+2,+verilator+seed+9 \
  parity-1:+TEST=random,+SEED=21,+PARITY=1,+verilator+rand+reset+2,+verilator+seed+21 \
  parity-2:+TEST=random,+SEED=22,+PARITY=1,+TICKDIV=16,+RETENTION=192,+TIMEOUT=2,+ERRORS=10,+verilator+rand+reset+2,+verilator+seed+22 \
  parity-3:+TEST=random,+SEED=23,+PARITY=1,+RESETS=2,+TIMEOUT=5,+verilator+rand+reset+2,+verilator+seed+23 \
  parity-4:+TEST=random,+SEED=24,+PARITY=1,+LOAD=1,+TICKDIV=32,+RETENTION=64,+verilator+rand+reset+2,+verilator+seed+24 \
  write-burst-1:+TEST=random,+SEED=31,+STRICT=1,+BURST=1,+ERRORS=0,+RING=7,+LOAD=1,+ALLOCS=15,+verilator+rand+reset+2,+verilator+seed+31 \
  write-burst-8:+TEST=random,+SEED=32,+STRICT=1,+BURST=8,+ERRORS=0,+RING=7,+LOAD=1,+ALLOCS=15,+verilator+rand+reset+2,+verilator+seed+32 \
  write-random:+TEST=random,+SEED=33,+STRICT=1,+ERRORS=1,+RING=7,+LOAD=1,+ALLOCS=15,+CYCLES=190000,+PACKETS=20000,+verilator+rand+reset+2,+verilator+seed+33

# Runs of tb_bufmgr built with 64 streams
BUFMGR_WIDE_RUNS := \
  write-burst-64:+TEST=random,+SEED=34,+STRICT=1,+BURST=64,+ERRORS=0,+RING=7,+LOAD=1,+ALLOCS=15,+TICKDIV=512,+verilator+rand+reset+2,+verilator+seed+34

# --------------------------------------------------------------------------
# Build once, run every seed
# --------------------------------------------------------------------------

BUFMGR_BIN      := $(BUFMGR_BUILD)/tb_bufmgr/Vtb_bufmgr
BUFMGR_WIDE_BIN := $(BUFMGR_BUILD)/tb_bufmgr_wide/Vtb_bufmgr
BUFMGR_OPS_BIN  := $(BUFMGR_BUILD)/tb_bufmgr_ops/Vtb_bufmgr_ops
BUFMGR_DEPS     := $(COVERAGE_STAMP) dv/bufmgr/bufmgr.vlt rtl/common/common.f rtl/core/bufmgr.f \
                   $(shell cat rtl/common/common.f rtl/core/bufmgr.f) rtl/core/jsn_pkg.sv \
                   dv/formal/formal.vlt dv/formal/jsn_formal_inflight.sv dv/formal/jsn_formal_arb.sv \
                   dv/formal/jsn_formal_bufmgr.sv

comma := ,
run_name = $(word 1,$(subst :, ,$(1)))

CASES_test-bufmgr := $(foreach run,$(BUFMGR_RUNS) $(BUFMGR_WIDE_RUNS),$(call run_name,$(run))) ops

BUFMGR_PICK      := $(call pick_runs,$(BUFMGR_RUNS))
BUFMGR_WIDE_PICK := $(call pick_runs,$(BUFMGR_WIDE_RUNS))
BUFMGR_OPS_PICK  := $(call pick_cases,ops)

# $(1) folder, $(2) extra Verilator arguments and sources. A failed build
# leaves no binary of an earlier one to run.
define bufmgr_build
	@mkdir -p $(BUFMGR_BUILD)/$(1)
	@rm -f $@
	@$(BUFMGR_VERILATOR) -Mdir $(BUFMGR_BUILD)/$(1) $(2) > $(BUFMGR_BUILD)/$(1)/build.log 2>&1 || \
	  { echo "FAIL bufmgr-$(1): build error, see $(BUFMGR_BUILD)/$(1)/build.log"; exit 1; }
endef

$(BUFMGR_BIN): $(BUFMGR_DEPS) dv/bufmgr/jsn_bufmgr_ref_pkg.sv dv/bufmgr/tb_bufmgr.sv
	$(call bufmgr_build,tb_bufmgr,--top-module tb_bufmgr $(BUFMGR_SOURCES) \
	  dv/bufmgr/jsn_bufmgr_ref_pkg.sv dv/bufmgr/tb_bufmgr.sv)

# The same testbench with 64 streams
$(BUFMGR_WIDE_BIN): $(BUFMGR_DEPS) dv/bufmgr/jsn_bufmgr_ref_pkg.sv dv/bufmgr/tb_bufmgr.sv
	$(call bufmgr_build,tb_bufmgr_wide,--top-module tb_bufmgr -DTB_STREAMS=64 $(BUFMGR_SOURCES) \
	  dv/bufmgr/jsn_bufmgr_ref_pkg.sv dv/bufmgr/tb_bufmgr.sv)

$(BUFMGR_OPS_BIN): $(BUFMGR_DEPS) dv/bufmgr/tb_bufmgr_ops.sv
	$(call bufmgr_build,tb_bufmgr_ops,--top-module tb_bufmgr_ops $(BUFMGR_SOURCES) dv/bufmgr/tb_bufmgr_ops.sv)

define bufmgr_run
  name=$(word 1,$(subst :, ,$(1))); \
  args="$(subst $(comma), ,$(word 2,$(subst :, ,$(1))))"; \
  log=$(BUFMGR_BUILD)/$(2)/$$name.log; \
  if ! timeout 600 $(BUFMGR_BUILD)/$(2)/Vtb_bufmgr $$args \
      $(call coverage_file,bufmgr-$$name) > $$log 2>&1; then \
    echo "FAIL bufmgr-$$name: simulation error, see $$log"; failed=1; \
  elif ! grep -q "^PASS " $$log || grep -q "^FAIL \|%Error\|Assertion failed" $$log; then \
    echo "FAIL bufmgr-$$name: see $$log"; failed=1; \
  else \
    echo "PASS bufmgr-$$name"; \
  fi;
endef

test-bufmgr: $(if $(BUFMGR_PICK),$(BUFMGR_BIN)) $(if $(BUFMGR_WIDE_PICK),$(BUFMGR_WIDE_BIN)) \
             $(if $(BUFMGR_OPS_PICK),$(BUFMGR_OPS_BIN))
	$(call check_case,test-bufmgr)
	@failed=0; \
	$(foreach run,$(BUFMGR_PICK),$(call bufmgr_run,$(run),tb_bufmgr)) \
	$(foreach run,$(BUFMGR_WIDE_PICK),$(call bufmgr_run,$(run),tb_bufmgr_wide)) \
	$(if $(BUFMGR_OPS_PICK),$(bufmgr_ops_run)) \
	exit $$failed

define bufmgr_ops_run
	log=$(BUFMGR_BUILD)/tb_bufmgr_ops/run.log; \
	if ! timeout 600 $(BUFMGR_OPS_BIN) $(call coverage_file,bufmgr-ops) > $$log 2>&1 || \
	     ! grep -q "^PASS " $$log || grep -q "^FAIL \|%Error" $$log; then \
	  echo "FAIL bufmgr-ops: see $$log"; failed=1; \
	else \
	  echo "PASS bufmgr-ops"; \
	fi;
endef
