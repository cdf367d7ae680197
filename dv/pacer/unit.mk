# ==========================================================================
# unit.mk : pacer and path rate unit test
# ==========================================================================

UNIT_TESTS += test-pacer

.PHONY: test-pacer test-pacer-long

PACER_DIR         := $(BUILD)/pacer
PACER_SMALL_BIN   := $(PACER_DIR)/small/Vtb_pacer
PACER_FULL_BIN    := $(PACER_DIR)/full/Vtb_pacer
PACER_SRC         := dv/pacer/pacer.vlt rtl/core/jsn_pkg.sv \
                     $(shell cat rtl/common/common.f) \
                     $(shell cat rtl/core/pacer.f) \
                     dv/pacer/tb_pacer.sv
PACER_SMALL_TESTS := one_stream eight_streams drift rate_change restart idle_wake bucket reset \
                     short_frames retx_departure mode_race parity_groups parity_charge parity_wait \
                     two_path zero_rate segment_bound
PACER_FULL_TESTS  := many_streams many_mixed many_reads

PACER_VFLAGS      := --binary --timing -Wall --assert -j 2 $(VERILATOR_COVERAGE) --top-module tb_pacer \
                     -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1"
PACER_FILES       := dv/pacer/pacer.vlt rtl/core/jsn_pkg.sv -f rtl/common/common.f \
                     -f rtl/core/pacer.f dv/pacer/tb_pacer.sv

$(PACER_SMALL_BIN): $(COVERAGE_STAMP) $(PACER_SRC) rtl/common/common.f rtl/core/pacer.f
	@mkdir -p $(PACER_DIR)/small
	$(VERILATOR) $(PACER_VFLAGS) -Mdir $(PACER_DIR)/small $(PACER_FILES) \
	  > $(PACER_DIR)/small/build.log 2>&1 || \
	  { tail -n 30 $(PACER_DIR)/small/build.log; echo "FAIL pacer_build: build error"; exit 1; }

$(PACER_FULL_BIN): $(COVERAGE_STAMP) $(PACER_SRC) rtl/common/common.f rtl/core/pacer.f
	@mkdir -p $(PACER_DIR)/full
	$(VERILATOR) $(PACER_VFLAGS) -GFULL=1 -Mdir $(PACER_DIR)/full $(PACER_FILES) \
	  > $(PACER_DIR)/full/build.log 2>&1 || \
	  { tail -n 30 $(PACER_DIR)/full/build.log; echo "FAIL pacer_build: build error"; exit 1; }

# A run passes only with its PASS line, a zero exit code and no error or
# assertion message. Results are named pacer_<test> for the summary.
define pacer_run
	@fail=0; \
	for item in $(1); do \
	  bin=$${item%%:*}; test=$${item##*:}; \
	  log=$(PACER_DIR)/$$test.log; \
	  $$bin +TEST=$$test $(call coverage_file,pacer-$$test) > $$log 2>&1; code=$$?; \
	  grep -E '^(figure|miss)' $$log; \
	  if [ $$code -eq 0 ] && grep -q "^PASS $$test$$" $$log && \
	     ! grep -q -E '%Error|Assertion failed|^ERROR' $$log; then \
	    echo "PASS pacer_$$test"; \
	  else \
	    grep -E '%Error|^ERROR' $$log | head -n 5; \
	    echo "FAIL pacer_$$test: see $$log"; fail=1; \
	  fi; \
	done; \
	exit $$fail
endef

CASES_test-pacer  := $(PACER_SMALL_TESTS) $(PACER_FULL_TESTS)
PACER_SMALL_PICK  := $(call pick_cases,$(PACER_SMALL_TESTS))
PACER_FULL_PICK   := $(call pick_cases,$(PACER_FULL_TESTS))

test-pacer: $(if $(PACER_SMALL_PICK),$(PACER_SMALL_BIN)) $(if $(PACER_FULL_PICK),$(PACER_FULL_BIN))
	$(call check_case,test-pacer)
	$(call pacer_run,$(addprefix $(PACER_SMALL_BIN):,$(PACER_SMALL_PICK)) \
	  $(addprefix $(PACER_FULL_BIN):,$(PACER_FULL_PICK)))

# 64 streams over the full 10,000 packets, several minutes, outside CI
test-pacer-long: $(PACER_FULL_BIN)
	$(call pacer_run,$(PACER_FULL_BIN):many_long)

# --------------------------------------------------------------------------
# Offline feasibility of the drift run's late departures (outside CI)
# --------------------------------------------------------------------------

# Fails while any departure beyond 260 cycles lies outside every interval
# whose windows need more port time than it has (dv/pacer/check_feasible.py).
.PHONY: check-pacer-feasibility

check-pacer-feasibility: $(PACER_SMALL_BIN)
	@$(PACER_SMALL_BIN) +TEST=drift +DEPARTURE_LOG=$(PACER_DIR)/drift_departures.txt \
	  > $(PACER_DIR)/drift_feasibility.log 2>&1; \
	grep -E '^figure drift: [0-9]+ departures' $(PACER_DIR)/drift_feasibility.log || \
	  { echo "FAIL feasibility: the drift run printed no departure figure"; exit 1; }
	$(PYTHON) dv/pacer/check_feasible.py $(PACER_DIR)/drift_departures.txt
