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
                     short_frames retx_departure mode_race parity_groups parity_wait two_path \
                     zero_rate
PACER_FULL_TESTS  := many_streams many_mixed many_reads

PACER_VFLAGS      := --binary --timing -Wall --assert -j 2 $(VERILATOR_COVERAGE) --top-module tb_pacer \
                     -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1"
PACER_FILES       := dv/pacer/pacer.vlt rtl/core/jsn_pkg.sv -f rtl/common/common.f \
                     -f rtl/core/pacer.f dv/pacer/tb_pacer.sv

$(PACER_SMALL_BIN): $(PACER_SRC) rtl/common/common.f rtl/core/pacer.f
	@mkdir -p $(PACER_DIR)/small
	$(VERILATOR) $(PACER_VFLAGS) -Mdir $(PACER_DIR)/small $(PACER_FILES) \
	  > $(PACER_DIR)/small/build.log 2>&1 || \
	  { tail -n 30 $(PACER_DIR)/small/build.log; echo "FAIL pacer_build: build error"; exit 1; }

$(PACER_FULL_BIN): $(PACER_SRC) rtl/common/common.f rtl/core/pacer.f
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

test-pacer: $(PACER_SMALL_BIN) $(PACER_FULL_BIN)
	$(call pacer_run,$(addprefix $(PACER_SMALL_BIN):,$(PACER_SMALL_TESTS)) \
	  $(addprefix $(PACER_FULL_BIN):,$(PACER_FULL_TESTS)))

# 64 streams over the full 10,000 packets, several minutes, outside CI
test-pacer-long: $(PACER_FULL_BIN)
	$(call pacer_run,$(PACER_FULL_BIN):many_long)
