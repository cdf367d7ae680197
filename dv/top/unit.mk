# ==========================================================================
# unit.mk : top-level testbench build and test run
# ==========================================================================

BUILD        ?= build
TOP_FILELIST ?= $(or $(TOP_F),rtl/core/jsn_top.f)
TOP_BUILD    := $(BUILD)/top
TOP_SIM      := $(TOP_BUILD)/obj/Vtb_top
FULL_BUILD   := $(BUILD)/top_full
FULL_SIM     := $(FULL_BUILD)/obj/Vtb_top
TOP_LIST     := dv/tests/cases/top_tests.txt
TOP_WAIVERS  := $(wildcard rtl/lint.vlt)
TOP_TIMEOUT  ?= 1800
OUTAGE_TIMEOUT ?= 10800
TOP_VFLAGS   ?=
# The time presets of the time base and the pacer (pacer_wake_bit31 and
# pacer_wake_wrap40) are built into the testbench only.
TOP_DEFINES  := +define+JSN_TB_TIME_HOOK
# Every flop and memory starts from a random value, so that nothing passes
# on a zero start. Each run draws them from a seed of its own (the test's
# seed), which its log names on its first line.
TOP_XFLAGS   := --x-assign unique --x-initial unique
top_rand      = +verilator+rand+reset+2 +verilator+seed+$(1)
PCAP_PYTHON  := $(if $(wildcard $(BUILD)/venv/bin/python),$(BUILD)/venv/bin/python,$(or $(PYTHON),python3))

# The generated C++ is built without optimization, split into small files
# and compiled on every core. The tests are short enough to run slower.
# Verilator joins the files into one group per build job unless told
# otherwise, which on two cores gives two units of about 40 MB of C++ and
# 4 GB of compiler memory each, so the group count is fixed.
TOP_OPT      := -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0 \
                --output-split 20000 --output-split-cfuncs 2000 --output-groups 64
NPROC        ?= $(shell nproc)
TOP_JOBS     ?= $(NPROC)

TOP_DV_FILES := dv/tlm/jsn_tlm_pkg.sv \
                dv/top/jsn_tb_power_probe.sv \
                dv/tlm/jsn_tlm_rate_pkg.sv \
                dv/tb/jsn_tb_axis_src.sv \
                dv/tb/jsn_tb_axi_mem.sv \
                dv/tb/jsn_tb_apb_master.sv \
                dv/tb/jsn_tb_mac_sink.sv \
                dv/tb/jsn_tb_report_src.sv \
                dv/tb/jsn_tb_axi_checker.sv \
                dv/tb/jsn_tb_axis_checker.sv \
                dv/top/jsn_tb_path_monitor.sv \
                dv/top/jsn_tb_read_trace.sv \
                dv/top/jsn_tb_cover.sv \
                dv/top/tb_top.sv
TOP_RTL      := $(wildcard rtl/common/*.sv rtl/core/*.sv rtl/core/*.f rtl/common/*.f)

BFM_SIM      := $(TOP_BUILD)/selftest/Vjsn_tb_selftest
BFM_FILES    := dv/tlm/jsn_tlm_pkg.sv \
                dv/tb/jsn_tb_axi_mem.sv \
                dv/tb/jsn_tb_mac_sink.sv \
                dv/tb/jsn_tb_axi_checker.sv \
                dv/tb/jsn_tb_axis_checker.sv \
                dv/tb/jsn_tb_selftest.sv

UNIT_TESTS += test-tb test-top

.PHONY: test-tb test-top test-outage measure-pacing measure-throughput measure-throughput-64 \
        measure-retx-latency

# The self-test uses only part of the model package, so its unused
# parameters are not reported.
$(BFM_SIM): $(BFM_FILES)
	@mkdir -p $(TOP_BUILD)/selftest
	verilator --binary --timing -Wall -Wno-UNUSEDPARAM --assert -j 2 --top-module jsn_tb_selftest $(TOP_OPT) \
	  --timescale 1ns/1ps -Mdir $(TOP_BUILD)/selftest $(BFM_FILES)

test-tb: $(BFM_SIM)
	@cd $(TOP_BUILD)/selftest && timeout $(TOP_TIMEOUT) ./Vjsn_tb_selftest > selftest.log 2>&1 < /dev/null; \
	verdict=$$(grep -E "^(PASS|FAIL) bfm_selftest" selftest.log | head -n 1); \
	[ -n "$$verdict" ] || verdict="FAIL bfm_selftest: no verdict, see $(TOP_BUILD)/selftest/selftest.log"; \
	echo "$$verdict"; \
	case "$$verdict" in PASS*) ;; *) exit 1;; esac

$(TOP_SIM): $(COVERAGE_STAMP) $(TOP_FILELIST) $(TOP_RTL) $(TOP_DV_FILES) $(wildcard dv/top/tests/*.svh)
	@mkdir -p $(TOP_BUILD)/obj
	verilator --binary --timing -Wall --assert -j $(NPROC) --top-module tb_top $(TOP_OPT) $(TOP_XFLAGS) $(TOP_VFLAGS) \
	  $(TOP_DEFINES) $(VERILATOR_COVERAGE) --timescale 1ns/1ps -Mdir $(TOP_BUILD)/obj $(TOP_WAIVERS) -f $(TOP_FILELIST) +incdir+dv/top $(TOP_DV_FILES)

# A test without a verdict line (crash, assertion stop, time-out) counts
# as failed. The pcap check runs last, over the files of this run only.
# With CASE the list is cut to that test's line
CASES_test-top := $(shell sed 's/\#.*//' $(TOP_LIST) | awk 'NF >= 2 {print $$1}')

test-top: $(TOP_SIM)
	$(call check_case,test-top)
	@mkdir -p $(TOP_BUILD)/logs $(TOP_BUILD)/pcap
	@rm -f $(TOP_BUILD)/pcap/*.pcap $(TOP_BUILD)/pcap/*.expect
	@sed 's/#.*//' $(TOP_LIST) | awk -v name="$(CASE)" 'NF >= 2 && (name == "" || $$1 == name)' \
	  > $(TOP_BUILD)/logs/case_list.txt
	@dv/top/run_list.sh $(TOP_SIM) $(TOP_BUILD)/logs/case_list.txt $(TOP_BUILD)/logs $(TOP_BUILD)/pcap $(TOP_TIMEOUT) $(TOP_JOBS) \
	  $(COVERAGE_DIR); \
	read -r passed failed notrun < $(TOP_BUILD)/logs/run_list.count; \
	log=$(TOP_BUILD)/logs/pcap_check.log; \
	timeout $(TOP_TIMEOUT) $(PCAP_PYTHON) dv/top/check_pcap.py $(TOP_BUILD)/pcap > $$log 2>&1 < /dev/null; \
	verdict=$$(grep -E "^(PASS|FAIL) pcap_check" $$log | head -n 1); \
	[ -n "$$verdict" ] || verdict="FAIL pcap_check: no verdict, see $$log"; \
	grep "^NOTE" $$log; \
	echo "$$verdict"; \
	case "$$verdict" in \
	  PASS*) passed=$$((passed + 1));; \
	  *)     failed=$$((failed + 1));; \
	esac; \
	echo "$$passed passed, $$failed failed, $$notrun not run"; \
	[ $$failed -eq 0 ]

# --------------------------------------------------------------------------
# Long test, outside the test list
# --------------------------------------------------------------------------

# release_point_outage sends over 65,536 frames, which takes hours in the
# -O0 build. It has its own pcap folder and check, and either failing
# fails the target.
test-outage: $(TOP_SIM)
	@mkdir -p $(TOP_BUILD)/logs $(TOP_BUILD)/pcap_outage
	@rm -f $(TOP_BUILD)/pcap_outage/*.pcap $(TOP_BUILD)/pcap_outage/*.expect
	@name=release_point_outage; log=$(TOP_BUILD)/logs/$$name.log; start=$$(date +%s); \
	args="+TEST=$$name +SEED=36 +PCAP_DIR=$(TOP_BUILD)/pcap_outage +WATCHDOG=3000000 $(call top_rand,36)"; \
	echo "RUN $$args" > $$log; \
	timeout $(OUTAGE_TIMEOUT) $(TOP_SIM) $$args \
	  +verilator+coverage+file+$(TOP_BUILD)/logs/$$name.dat >> $$log 2>&1 < /dev/null; \
	verdict=$$(grep -E "^(PASS|FAIL) $$name" $$log | head -n 1); \
	[ -n "$$verdict" ] || verdict="FAIL $$name: no verdict, see $$log"; \
	echo "$$verdict ($$(( $$(date +%s) - start )) s)"; \
	log=$(TOP_BUILD)/logs/pcap_check_outage.log; \
	timeout $(OUTAGE_TIMEOUT) $(PCAP_PYTHON) dv/top/check_pcap.py $(TOP_BUILD)/pcap_outage > $$log 2>&1 < /dev/null; \
	pcap=$$(grep -E "^(PASS|FAIL) pcap_check" $$log | head -n 1); \
	[ -n "$$pcap" ] || pcap="FAIL pcap_check: no verdict, see $$log"; \
	grep "^NOTE" $$log; \
	echo "$$pcap"; \
	case "$$verdict" in PASS*) ;; *) exit 1;; esac; \
	case "$$pcap" in PASS*) ;; *) exit 1;; esac

# --------------------------------------------------------------------------
# Measurements of the block's targets, outside the test list
# --------------------------------------------------------------------------

# Each prints its MEASURE lines and a verdict. A missed target fails the
# target and is printed as missed.
MEASURE_ARGS ?=
measure-pacing measure-throughput measure-retx-latency: measure-%: $(TOP_SIM)
	@mkdir -p $(TOP_BUILD)/logs $(TOP_BUILD)/pcap
	@name=measure_$(subst -,_,$*); log=$(TOP_BUILD)/logs/$$name.log; \
	args="+TEST=$$name +SEED=20 +PCAP_DIR=$(TOP_BUILD)/pcap +WATCHDOG=4000000 $(MEASURE_ARGS) $(call top_rand,20)"; \
	echo "RUN $$args" > $$log; \
	timeout 1800 $(TOP_SIM) $$args \
	  +verilator+coverage+file+$(TOP_BUILD)/logs/$$name.dat >> $$log 2>&1 < /dev/null; \
	grep -E "^MEASURE" $$log; \
	verdict=$$(grep -E "^(PASS|FAIL) $$name" $$log | head -n 1); \
	[ -n "$$verdict" ] || verdict="FAIL $$name: no verdict, see $$log"; \
	echo "$$verdict"; \
	case "$$verdict" in PASS*) ;; *) exit 1;; esac

# The full-size configuration is built on its own and runs only the
# 64-stream measurement.
$(FULL_SIM): $(TOP_FILELIST) $(TOP_RTL) $(TOP_DV_FILES) $(wildcard dv/top/tests/*.svh)
	@mkdir -p $(FULL_BUILD)/obj
	verilator --binary --timing -Wall --assert -j $(NPROC) --top-module tb_top $(TOP_OPT) $(TOP_XFLAGS) $(TOP_VFLAGS) \
	  +define+JSN_TB_FULL --timescale 1ns/1ps -Mdir $(FULL_BUILD)/obj $(TOP_WAIVERS) \
	  -f $(TOP_FILELIST) +incdir+dv/top $(TOP_DV_FILES)

# The pcap check reads the frames of this run back and fails the target too.
# MEASURE64_ARGS=+PARITY gives every stream k = 32 and r = 4.
MEASURE64_ARGS ?=
measure-throughput-64: $(FULL_SIM)
	@mkdir -p $(FULL_BUILD)/logs $(FULL_BUILD)/pcap
	@rm -f $(FULL_BUILD)/pcap/*.pcap $(FULL_BUILD)/pcap/*.expect
	@name=measure_throughput_64; log=$(FULL_BUILD)/logs/$$name.log; \
	args="+TEST=$$name +SEED=21 +PCAP_DIR=$(FULL_BUILD)/pcap +WATCHDOG=1000000 $(MEASURE64_ARGS) $(call top_rand,21)"; \
	echo "RUN $$args" > $$log; \
	timeout 1800 $(FULL_SIM) $$args >> $$log 2>&1 < /dev/null; \
	grep -E "^MEASURE" $$log; \
	verdict=$$(grep -E "^(PASS|FAIL) $$name" $$log | head -n 1); \
	[ -n "$$verdict" ] || verdict="FAIL $$name: no verdict, see $$log"; \
	echo "$$verdict"; \
	log=$(FULL_BUILD)/logs/pcap_check.log; \
	timeout $(TOP_TIMEOUT) $(PCAP_PYTHON) dv/top/check_pcap.py $(FULL_BUILD)/pcap > $$log 2>&1 < /dev/null; \
	pcap=$$(grep -E "^(PASS|FAIL) pcap_check" $$log | head -n 1); \
	[ -n "$$pcap" ] || pcap="FAIL pcap_check: no verdict, see $$log"; \
	grep "^NOTE" $$log; \
	echo "$$pcap"; \
	case "$$verdict" in PASS*) ;; *) exit 1;; esac; \
	case "$$pcap" in PASS*) ;; *) exit 1;; esac

# Statistics bursts with 64 streams dropping at once need the full-size
# configuration. The test and the pcap check over its files must pass.
.PHONY: test-stats-64
test-stats-64: $(FULL_SIM)
	@mkdir -p $(FULL_BUILD)/logs $(FULL_BUILD)/pcap_stats
	@rm -f $(FULL_BUILD)/pcap_stats/*.pcap $(FULL_BUILD)/pcap_stats/*.expect
	@name=stats_bursts_64; log=$(FULL_BUILD)/logs/$$name.log; start=$$(date +%s); \
	args="+TEST=$$name +SEED=81 +PCAP_DIR=$(FULL_BUILD)/pcap_stats +WATCHDOG=1000000 $(call top_rand,81)"; \
	echo "RUN $$args" > $$log; \
	timeout $(TOP_TIMEOUT) $(FULL_SIM) $$args >> $$log 2>&1 < /dev/null; \
	verdict=$$(grep -E "^(PASS|FAIL) $$name" $$log | head -n 1); \
	[ -n "$$verdict" ] || verdict="FAIL $$name: no verdict, see $$log"; \
	echo "$$verdict ($$(( $$(date +%s) - start )) s)"; \
	log=$(FULL_BUILD)/logs/pcap_check_stats.log; \
	timeout $(TOP_TIMEOUT) $(PCAP_PYTHON) dv/top/check_pcap.py $(FULL_BUILD)/pcap_stats > $$log 2>&1 < /dev/null; \
	pcap=$$(grep -E "^(PASS|FAIL) pcap_check" $$log | head -n 1); \
	[ -n "$$pcap" ] || pcap="FAIL pcap_check: no verdict, see $$log"; \
	grep "^NOTE" $$log; \
	echo "$$pcap"; \
	case "$$verdict" in PASS*) ;; *) exit 1;; esac; \
	case "$$pcap" in PASS*) ;; *) exit 1;; esac

# The path bound after parity groups, on stream 70 and path 2 of the
# full-size configuration. Both tests and the pcap check over their files
# must pass.
PATH_PARITY_PCAP := $(FULL_BUILD)/pcap_path_parity
PATH_PARITY_RUNS := "path_parity_short_128 393" "path_parity_full_128 394"

.PHONY: test-path-parity-128
test-path-parity-128: $(FULL_SIM)
	@mkdir -p $(FULL_BUILD)/logs $(PATH_PARITY_PCAP)
	@rm -f $(PATH_PARITY_PCAP)/*.pcap $(PATH_PARITY_PCAP)/*.expect
	@failed=0; \
	for run in $(PATH_PARITY_RUNS); do \
	  set -- $$run; name=$$1; seed=$$2; \
	  log=$(FULL_BUILD)/logs/$$name.log; start=$$(date +%s); \
	  args="+TEST=$$name +SEED=$$seed +PCAP_DIR=$(PATH_PARITY_PCAP) $(call top_rand,$$seed)"; \
	  echo "RUN $$args" > $$log; \
	  timeout $(TOP_TIMEOUT) $(FULL_SIM) $$args >> $$log 2>&1 < /dev/null; \
	  verdict=$$(grep -E "^(PASS|FAIL) $$name" $$log | head -n 1); \
	  [ -n "$$verdict" ] || verdict="FAIL $$name: no verdict, see $$log"; \
	  echo "$$verdict ($$(( $$(date +%s) - start )) s)"; \
	  case "$$verdict" in PASS*) ;; *) failed=1;; esac; \
	done; \
	log=$(FULL_BUILD)/logs/pcap_check_path_parity.log; \
	timeout $(TOP_TIMEOUT) $(PCAP_PYTHON) dv/top/check_pcap.py $(PATH_PARITY_PCAP) > $$log 2>&1 < /dev/null; \
	pcap=$$(grep -E "^(PASS|FAIL) pcap_check" $$log | head -n 1); \
	[ -n "$$pcap" ] || pcap="FAIL pcap_check: no verdict, see $$log"; \
	grep "^NOTE" $$log; \
	echo "$$pcap"; \
	case "$$pcap" in PASS*) ;; *) failed=1;; esac; \
	[ $$failed -eq 0 ]

# Packets committed before SEGMENT is lowered, on stream 70 and path 21 of
# the full-size configuration. Both tests and the pcap check over their
# files must pass.
SEGMENT_LOWERED_PCAP := $(FULL_BUILD)/pcap_segment_lowered
SEGMENT_LOWERED_RUNS := "segment_lowered_reads_128 453" "segment_lowered_path_128 454"

.PHONY: test-segment-lowered-128
test-segment-lowered-128: $(FULL_SIM)
	@mkdir -p $(FULL_BUILD)/logs $(SEGMENT_LOWERED_PCAP)
	@rm -f $(SEGMENT_LOWERED_PCAP)/*.pcap $(SEGMENT_LOWERED_PCAP)/*.expect
	@failed=0; \
	for run in $(SEGMENT_LOWERED_RUNS); do \
	  set -- $$run; name=$$1; seed=$$2; \
	  log=$(FULL_BUILD)/logs/$$name.log; start=$$(date +%s); \
	  args="+TEST=$$name +SEED=$$seed +PCAP_DIR=$(SEGMENT_LOWERED_PCAP) $(call top_rand,$$seed)"; \
	  echo "RUN $$args" > $$log; \
	  timeout $(TOP_TIMEOUT) $(FULL_SIM) $$args >> $$log 2>&1 < /dev/null; \
	  verdict=$$(grep -E "^(PASS|FAIL) $$name" $$log | head -n 1); \
	  [ -n "$$verdict" ] || verdict="FAIL $$name: no verdict, see $$log"; \
	  echo "$$verdict ($$(( $$(date +%s) - start )) s)"; \
	  case "$$verdict" in PASS*) ;; *) failed=1;; esac; \
	done; \
	log=$(FULL_BUILD)/logs/pcap_check_segment_lowered.log; \
	timeout $(TOP_TIMEOUT) $(PCAP_PYTHON) dv/top/check_pcap.py $(SEGMENT_LOWERED_PCAP) > $$log 2>&1 < /dev/null; \
	pcap=$$(grep -E "^(PASS|FAIL) pcap_check" $$log | head -n 1); \
	[ -n "$$pcap" ] || pcap="FAIL pcap_check: no verdict, see $$log"; \
	grep "^NOTE" $$log; \
	echo "$$pcap"; \
	case "$$pcap" in PASS*) ;; *) failed=1;; esac; \
	[ $$failed -eq 0 ]

# --------------------------------------------------------------------------
# Long write error runs and throughput with loss, outside the test list
# --------------------------------------------------------------------------

# write_error_random sends 20,000 packets on the reduced build, and the 8-
# and 64-stream bursts need the full-size configuration. Each test and the
# pcap check over their files must pass.
WRITE_ERROR_TIMEOUT ?= 3600
WRITE_ERROR_PCAP    := $(TOP_BUILD)/pcap_write_errors
WRITE_ERROR_RUNS    := "$(TOP_SIM) write_error_random 71 +WATCHDOG=2000000" \
                       "$(FULL_SIM) write_error_bursts_8 72" \
                       "$(FULL_SIM) write_error_bursts_64 73"

.PHONY: test-write-errors measure-throughput-loss

test-write-errors: $(TOP_SIM) $(FULL_SIM)
	@mkdir -p $(TOP_BUILD)/logs $(WRITE_ERROR_PCAP)
	@rm -f $(WRITE_ERROR_PCAP)/*.pcap $(WRITE_ERROR_PCAP)/*.expect
	@failed=0; \
	for run in $(WRITE_ERROR_RUNS); do \
	  set -- $$run; sim=$$1; name=$$2; seed=$$3; shift 3; \
	  log=$(TOP_BUILD)/logs/$$name.log; start=$$(date +%s); \
	  args="+TEST=$$name +SEED=$$seed +PCAP_DIR=$(WRITE_ERROR_PCAP) $$* $(call top_rand,$$seed)"; \
	  echo "RUN $$args" > $$log; \
	  timeout $(WRITE_ERROR_TIMEOUT) $$sim $$args \
	    +verilator+coverage+file+$(TOP_BUILD)/logs/$$name.dat >> $$log 2>&1 < /dev/null; \
	  verdict=$$(grep -E "^(PASS|FAIL) $$name" $$log | head -n 1); \
	  [ -n "$$verdict" ] || verdict="FAIL $$name: no verdict, see $$log"; \
	  echo "$$verdict ($$(( $$(date +%s) - start )) s)"; \
	  case "$$verdict" in PASS*) ;; *) failed=1;; esac; \
	done; \
	log=$(TOP_BUILD)/logs/pcap_check_write_errors.log; \
	timeout $(TOP_TIMEOUT) $(PCAP_PYTHON) dv/top/check_pcap.py $(WRITE_ERROR_PCAP) > $$log 2>&1 < /dev/null; \
	pcap=$$(grep -E "^(PASS|FAIL) pcap_check" $$log | head -n 1); \
	[ -n "$$pcap" ] || pcap="FAIL pcap_check: no verdict, see $$log"; \
	grep "^NOTE" $$log; \
	echo "$$pcap"; \
	case "$$pcap" in PASS*) ;; *) failed=1;; esac; \
	[ $$failed -eq 0 ]

# 64 streams at 10 Gb/s per port with 2% loss on both sinks, 2,048 data
# frames per port. The figures and the pcap check must both pass.
LOSS_TIMEOUT ?= 7200
measure-throughput-loss: $(FULL_SIM)
	@mkdir -p $(FULL_BUILD)/logs $(FULL_BUILD)/pcap_loss
	@rm -f $(FULL_BUILD)/pcap_loss/*.pcap $(FULL_BUILD)/pcap_loss/*.expect
	@name=measure_throughput_loss; log=$(FULL_BUILD)/logs/$$name.log; start=$$(date +%s); \
	args="+TEST=$$name +SEED=22 +PCAP_DIR=$(FULL_BUILD)/pcap_loss +WATCHDOG=4000000 $(call top_rand,22)"; \
	echo "RUN $$args" > $$log; \
	timeout $(LOSS_TIMEOUT) $(FULL_SIM) $$args >> $$log 2>&1 < /dev/null; \
	grep -E "^MEASURE" $$log | grep -v " MISS "; \
	echo "$$(grep -c " MISS " $$log) departures printed as misses in $$log"; \
	verdict=$$(grep -E "^(PASS|FAIL) $$name" $$log | head -n 1); \
	[ -n "$$verdict" ] || verdict="FAIL $$name: no verdict, see $$log"; \
	echo "$$verdict ($$(( $$(date +%s) - start )) s)"; \
	log=$(FULL_BUILD)/logs/pcap_check_loss.log; \
	timeout $(TOP_TIMEOUT) $(PCAP_PYTHON) dv/top/check_pcap.py $(FULL_BUILD)/pcap_loss > $$log 2>&1 < /dev/null; \
	pcap=$$(grep -E "^(PASS|FAIL) pcap_check" $$log | head -n 1); \
	[ -n "$$pcap" ] || pcap="FAIL pcap_check: no verdict, see $$log"; \
	grep "^NOTE" $$log; \
	echo "$$pcap"; \
	case "$$verdict" in PASS*) ;; *) exit 1;; esac; \
	case "$$pcap" in PASS*) ;; *) exit 1;; esac

# --------------------------------------------------------------------------
# Retransmit latency cases on the full-size configuration, outside CI
# --------------------------------------------------------------------------

# The latency cases of the test list run on the full-size build with their
# seeds and plusargs from the list. Every case and the pcap check over
# their files must pass.
LATENCY_CASES   := retx_latency_short_packets retx_latency_short_packets_read90 \
                   retx_latency_both_idle retx_latency_both_idle_read90 \
                   retx_latency_both_loaded retx_latency_both_loaded_read90 \
                   retx_latency_both_skew retx_latency_both_large_segment
LATENCY_TIMEOUT ?= 3600
LATENCY_LOGS    := $(FULL_BUILD)/logs_latency
LATENCY_PCAP    := $(FULL_BUILD)/pcap_latency

.PHONY: test-retx-latency-full
test-retx-latency-full: $(FULL_SIM)
	@mkdir -p $(LATENCY_LOGS) $(LATENCY_PCAP)
	@rm -f $(LATENCY_PCAP)/*.pcap $(LATENCY_PCAP)/*.expect
	@sed 's/#.*//' $(TOP_LIST) | awk -v names="$(LATENCY_CASES)" \
	  'BEGIN {split(names, list, " "); for (i in list) keep[list[i]] = 1} NF >= 2 && ($$1 in keep)' \
	  > $(LATENCY_LOGS)/case_list.txt
	@[ $$(wc -l < $(LATENCY_LOGS)/case_list.txt) -eq $(words $(LATENCY_CASES)) ] || \
	  { echo "FAIL test-retx-latency-full: not every latency case is in $(TOP_LIST)"; exit 1; }
	@dv/top/run_list.sh $(FULL_SIM) $(LATENCY_LOGS)/case_list.txt $(LATENCY_LOGS) $(LATENCY_PCAP) \
	  $(LATENCY_TIMEOUT) $(TOP_JOBS); \
	read -r passed failed notrun < $(LATENCY_LOGS)/run_list.count; \
	grep -h "^MEASURE" $(LATENCY_LOGS)/retx_latency_*.log; \
	log=$(LATENCY_LOGS)/pcap_check.log; \
	timeout $(TOP_TIMEOUT) $(PCAP_PYTHON) dv/top/check_pcap.py $(LATENCY_PCAP) > $$log 2>&1 < /dev/null; \
	verdict=$$(grep -E "^(PASS|FAIL) pcap_check" $$log | head -n 1); \
	[ -n "$$verdict" ] || verdict="FAIL pcap_check: no verdict, see $$log"; \
	grep "^NOTE" $$log; \
	echo "$$verdict"; \
	case "$$verdict" in \
	  PASS*) passed=$$((passed + 1));; \
	  *)     failed=$$((failed + 1));; \
	esac; \
	echo "$$passed passed, $$failed failed, $$notrun not run"; \
	[ $$failed -eq 0 ] && [ $$notrun -eq 0 ]
