# ==========================================================================
# synth.mk : synthesis, slow-corner timing and gate-level simulation
# ==========================================================================

BUILD        ?= build
PYTHON       ?= python3
SYNTH_CORES  ?= 4
SYNTH_WORK   := $(abspath $(BUILD)/synth)
SYNTH_CONFIG := $(abspath syn/config.mk)

# --------------------------------------------------------------------------
# Targets
# --------------------------------------------------------------------------

.PHONY: synth synth-small

synth:       JSN_SIZE := full
synth-small: JSN_SIZE := small

# The reduced configuration sits one level down, under the wrapper
synth:       STA_ROOT :=
synth-small: STA_ROOT := u_top/

SYNTH_FLOW = TMPDIR=/tmp $(MAKE) --no-print-directory -C $(SYNTH_WORK) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(SYNTH_CONFIG) WORK_HOME=$(SYNTH_WORK) JSN_SIZE=$(JSN_SIZE) \
  NUM_CORES=$(SYNTH_CORES)

STA_DIR = $(SYNTH_WORK)/sta_$(JSN_SIZE)

synth:       $(SYNTH_WORK)/sta_full/sta.tcl
synth-small: $(SYNTH_WORK)/sta_small/sta.tcl

synth synth-small:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || \
	  { echo "FAIL synth: FLOW_HOME does not point to OpenROAD-flow-scripts"; exit 1; }
	@command -v sta >/dev/null || { echo "FAIL synth: sta (OpenSTA) not on PATH"; exit 1; }
	$(SYNTH_FLOW) synth
	@rm -f $(STA_DIR)/summary.rpt $(STA_DIR)/paths.rpt
	@set -o pipefail; \
	variables=$$($(SYNTH_FLOW) print-SLOW_LIB_FILES print-RESULTS_DIR print-DESIGN_NAME print-SDC_FILE) || exit 1; \
	field() { echo "$$variables" | sed -n "s/^$$1: //p"; }; \
	JSN_STA_LIBS="$$(field SLOW_LIB_FILES)" \
	JSN_STA_NETLIST="$$(field RESULTS_DIR)/1_2_yosys.v" \
	JSN_STA_TOP="$$(field DESIGN_NAME)" \
	JSN_STA_SDC="$$(field SDC_FILE)" \
	JSN_STA_ROOT="$(STA_ROOT)" \
	JSN_STA_DIR="$(STA_DIR)" \
	sta -no_init -no_splash -exit $(STA_DIR)/sta.tcl 2>&1 | tee $(STA_DIR)/sta.log
	@set -o pipefail; $(PYTHON) syn/report.py $(STA_DIR)/summary.rpt | tee $(STA_DIR)/units.txt

$(SYNTH_WORK)/sta_full $(SYNTH_WORK)/sta_small:
	@mkdir -p $@

$(SYNTH_WORK)/sta_%/sta.tcl: syn/synth.mk | $(SYNTH_WORK)/sta_%
	$(file >$@,$(value JSN_STA_SCRIPT))

# --------------------------------------------------------------------------
# OpenSTA script, written to the build folder by the recipe above
# --------------------------------------------------------------------------

define JSN_STA_SCRIPT
# Written by syn/synth.mk

# Netlist and slow corner
foreach library $::env(JSN_STA_LIBS) {
  read_liberty $library
}
read_verilog $::env(JSN_STA_NETLIST)
link_design $::env(JSN_STA_TOP)
read_sdc $::env(JSN_STA_SDC)

set root $::env(JSN_STA_ROOT)
set directory $::env(JSN_STA_DIR)

# Instance path relative to the top of the configuration
proc relative_name {name} {
  global root
  if {$root ne "" && [string first $root $name] == 0} {
    return [string range $name [string length $root] end]
  }
  return $name
}

# First level under jsn_top, or (top) for ports and glue
proc unit_of {pin} {
  global root
  if {$root ne "" && [string first $root $pin] != 0} {
    return "(top)"
  }
  set parts [split [relative_name $pin] /]
  if {[llength $parts] < 3} {
    return "(top)"
  }
  return [lindex $parts 0]
}

# Cell outputs on the path, not counting the launching register
proc logic_levels {path_end} {
  set levels 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {[get_property $pin direction] eq "output" && ![$pin is_top_level_port]} {
      incr levels
    }
  }
  if {![[get_property $path_end startpoint] is_top_level_port]} {
    incr levels -1
  }
  return $levels
}

# Data pins only. The synchronized reset is one unbuffered net of some
# 30,000 loads until placement, and its transition of hundreds of ns would
# spread into every gate that it meets. The synchronizer is taken out of
# timing, so the reset is ideal, once the paths that the reset starts
# through logic have been counted. Recovery and removal are checked on the
# placed design only.
sta::set_recovery_removal_checks_enabled 0
# The engine reset is the port guard's release register. Its synchronizer
# drives only that register and the guard's select copy, so it stays timed.
set reset_registers {}
foreach cell [all_registers -cells -edge_triggered] {
  set name [get_full_name $cell]
  if {[string first ${root}u_port_guard/u_guard_sync/ $name] == 0 ||
      [string first ${root}u_port_guard/engine_q $name] == 0 ||
      [string first ${root}u_port_guard/engine_rst_n_o $name] == 0} {
    lappend reset_registers $cell
  }
}
if {[llength $reset_registers] == 0} {
  error "no reset registers at ${root}u_port_guard"
}
set reset_endpoints [llength [find_timing_paths -path_delay max -from $reset_registers \
  -group_path_count 100000000 -endpoint_path_count 1]]
set_disable_timing $reset_registers

# ==========================================================================
# Cells per unit
# ==========================================================================

set flops [dict create]
foreach cell [all_registers -cells -edge_triggered] {
  dict set flops [get_full_name $cell] 1
}

set units [dict create]
set cell_area [dict create]
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  set name [get_full_name $cell]
  set reference [get_property $cell ref_name]
  if {![dict exists $cell_area $reference]} {
    set library_cell [get_lib_cells -quiet */$reference]
    if {[llength $library_cell] != 1} {
      error "no single Liberty cell for $reference ($name)"
    }
    dict set cell_area $reference \
      [list [get_property $library_cell area] [get_property $library_cell is_memory]]
  }
  lassign [dict get $cell_area $reference] area is_memory
  set unit [unit_of "$name/pin"]
  if {![dict exists $units $unit]} {
    dict set units $unit [list 0 0.0 0 0]
  }
  lassign [dict get $units $unit] count total flop_count macro_count
  incr count
  set total [expr {$total + $area}]
  if {[dict exists $flops $name]} {
    incr flop_count
  }
  if {$is_memory} {
    incr macro_count
  }
  dict set units $unit [list $count $total $flop_count $macro_count]
}

# ==========================================================================
# Summary for syn/report.py
# ==========================================================================

set summary [open $directory/summary.rpt w]
puts $summary "jsn-sta-summary 1"
puts $summary "design\t$::env(JSN_STA_TOP)"
puts $summary "corner\tslow"
puts $summary "period\t[get_property [get_clocks clk] period]"
puts $summary "reset_endpoints\t$reset_endpoints"
puts $summary "slew_violations\t[sta::max_slew_violation_count]"
puts $summary "capacitance_violations\t[sta::max_capacitance_violation_count]"

puts $summary "\[units\]"
foreach unit [lsort [dict keys $units]] {
  lassign [dict get $units $unit] count total flop_count macro_count
  puts $summary [format "%s\t%d\t%.1f\t%d\t%d" $unit $count $total $flop_count $macro_count]
}

# Worst path to every endpoint, worst first
set path_ends [find_timing_paths -path_delay max -group_path_count 100000000 \
  -endpoint_path_count 1 -sort_by_slack]
set worst_of_unit [dict create]
puts $summary "\[endpoints\]"
foreach path_end $path_ends {
  set endpoint [get_full_name [get_property $path_end endpoint]]
  set startpoint [get_full_name [get_property $path_end startpoint]]
  set unit [unit_of $endpoint]
  if {![dict exists $worst_of_unit $unit]} {
    dict set worst_of_unit $unit $endpoint
  }
  puts $summary [format "%.3f\t%d\t%s\t%s" [get_property $path_end slack] \
    [logic_levels $path_end] [relative_name $endpoint] [relative_name $startpoint]]
}
puts $summary "\[end\]"
close $summary

# ==========================================================================
# Path reports
# ==========================================================================

sta::redirect_file_begin $directory/paths.rpt
puts "Worst setup path of each unit"
foreach unit [lsort [dict keys $worst_of_unit]] {
  puts "\nUnit $unit"
  report_checks -path_delay max -to [dict get $worst_of_unit $unit] \
    -fields {fanout cap slew input_pins} -digits 3
}
puts "\nTwenty worst setup paths, one per endpoint"
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout cap slew input_pins} -digits 3
puts "\nTotals"
report_wns -digits 3
report_tns -digits 3
puts "\nSlew and capacitance limits"
report_check_types -max_slew -max_capacitance -violators -digits 3
puts "\nSetup checks"
check_setup -verbose
sta::redirect_file_end
endef

# --------------------------------------------------------------------------
# One unit on its own
# --------------------------------------------------------------------------

# make synth-unit UNIT=jsn_retx [UNIT_SIZE=small] synthesizes one unit under
# jsn_top on its own, buffers it in its layout floorplan and times it at the
# slow corner, with the reset out of setup timing. It prints the cells by
# kind and the slack before and after buffering, and fails when a report or
# a line of it is missing.
UNIT       ?=
UNIT_SIZE  ?= full
UNIT_WORK   = $(abspath $(BUILD)/synth_unit/$(UNIT)_$(UNIT_SIZE))
UNIT_FLOW   = TMPDIR=/tmp $(MAKE) --no-print-directory -C $(UNIT_WORK) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(SYNTH_CONFIG) WORK_HOME=$(UNIT_WORK) JSN_UNIT=$(UNIT) JSN_SIZE=$(UNIT_SIZE) \
  NUM_CORES=$(SYNTH_CORES)
.PHONY: synth-unit

synth-unit:
	@test -n "$(UNIT)" || { echo "FAIL synth-unit: UNIT is not set"; exit 1; }
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || \
	  { echo "FAIL synth-unit: FLOW_HOME does not point to OpenROAD-flow-scripts"; exit 1; }
	@command -v openroad >/dev/null || { echo "FAIL synth-unit: openroad not on PATH"; exit 1; }
	@mkdir -p $(UNIT_WORK)
	$(UNIT_FLOW) synth
	@rm -f $(UNIT_WORK)/unit.rpt $(UNIT_WORK)/paths.rpt
	@set -o pipefail; \
	variables=$$($(UNIT_FLOW) print-SLOW_LIB_FILES print-RESULTS_DIR print-SDC_FILE \
	  print-TECH_LEF print-SC_LEF print-ADDITIONAL_LEFS print-DIE_AREA print-CORE_AREA \
	  print-PLACE_SITE) || exit 1; \
	field() { echo "$$variables" | sed -n "s/^$$1: //p"; }; \
	JSN_STA_LIBS="$$(field SLOW_LIB_FILES)" \
	JSN_STA_NETLIST="$$(field RESULTS_DIR)/1_2_yosys.v" \
	JSN_STA_TOP="$(UNIT)" JSN_STA_SIZE="$(UNIT_SIZE)" \
	JSN_STA_SDC="$$(field SDC_FILE)" \
	JSN_STA_DIR="$(UNIT_WORK)" \
	JSN_TECH_LEF="$$(field TECH_LEF)" JSN_SC_LEF="$$(field SC_LEF)" \
	JSN_MACRO_LEFS="$$(field ADDITIONAL_LEFS)" \
	JSN_DIE_AREA="$$(field DIE_AREA)" JSN_CORE_AREA="$$(field CORE_AREA)" \
	JSN_SITE="$$(field PLACE_SITE)" \
	openroad -no_init -no_splash -exit syn/unit_timing.tcl 2>&1 | tee $(UNIT_WORK)/timing.log
	@test -f $(UNIT_WORK)/unit.rpt || { echo "FAIL synth-unit: no $(UNIT_WORK)/unit.rpt"; exit 1; }
	@for field in unit size cells flops macros area '[kinds]' wns_unbuffered wns_buffered \
	    tns_buffered failing_endpoints '[end]'; do \
	  grep -q -F -- "$$field" $(UNIT_WORK)/unit.rpt || \
	    { echo "FAIL synth-unit: no $$field in $(UNIT_WORK)/unit.rpt"; exit 1; }; \
	done
	@cat $(UNIT_WORK)/unit.rpt
	@echo "synth-unit: paths in $(UNIT_WORK)/paths.rpt"

# --------------------------------------------------------------------------
# Gate-level simulation
# --------------------------------------------------------------------------

# GLS_SIZE=small (default) takes the netlist of make synth-small, whose top
# is the wrapper jsn_synth_small, and GLS_SIZE=full that of make synth.
GLS_SIZE    ?= small
GLS_WORK     = $(abspath $(BUILD)/gls/$(GLS_SIZE))
GLS_TOP      = $(if $(filter small,$(GLS_SIZE)),jsn_synth_small,jsn_top)
GLS_NETLIST ?= $(SYNTH_WORK)/results/ihp-sg13g2/$(GLS_TOP)/base/1_2_yosys.v
GLS_TIMEOUT ?= 7200
CELL_MODELS := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
SRAM_MODELS := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
GLS_SRAM    := dv/gls/jsn_gls_sram.sv
GLS_MEASURE := /usr/bin/time -f "%e %M"

.PHONY: gls-sram gls-reset gls-test

# Fails unless the netlist exists and every macro in it has a model
define GLS_NETLIST_CHECK
@test -f "$(GLS_NETLIST)" || \
  { echo "FAIL $(1): no netlist $(GLS_NETLIST), run make synth$(if $(filter small,$(GLS_SIZE)),-small)"; exit 1; }
@for macro in $$(grep -o 'RM_IHPSG13_[A-Za-z0-9_]*' $(GLS_NETLIST) | sort -u); do \
  grep -q "JSN_GLS_SRAM_[12]P($$macro," $(GLS_SRAM) || \
    { echo "FAIL $(1): no model for $$macro in $(GLS_SRAM)"; exit 1; }; \
done
@mkdir -p $(GLS_WORK)
endef

# Prints the wall time and peak memory that GLS_MEASURE wrote to a file
gls_usage = read -r seconds kilobytes < $(1); \
  echo "$(2): $$seconds s, peak $$(( kilobytes / 1024 )) MB"

# --------------------------------------------------------------------------
# SRAM models against the PDK's behavioural cores, in Icarus and Verilator
# --------------------------------------------------------------------------

GLS_SRAM_FILES = $(GLS_SRAM) dv/gls/jsn_gls_sram_tb.sv \
  $(SRAM_MODELS)/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
  $(SRAM_MODELS)/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v

gls-sram:
	@mkdir -p $(BUILD)/gls/sram
	@iverilog -g2012 -o $(BUILD)/gls/sram/sram.vvp -s jsn_gls_sram_tb $(GLS_SRAM_FILES) || \
	  { echo "FAIL gls_sram: Icarus compile"; exit 1; }
	@verilator --binary --timing -Wall --top-module jsn_gls_sram_tb -Mdir $(BUILD)/gls/sram/obj \
	  $(GLS_SRAM_FILES) -Wno-fatal > $(BUILD)/gls/sram/verilator.log 2>&1 || \
	  { echo "FAIL gls_sram: Verilator build, see $(BUILD)/gls/sram/verilator.log"; exit 1; }
	@failed=0; \
	for simulator in icarus verilator; do \
	  case $$simulator in \
	    icarus)    command="vvp -n $(BUILD)/gls/sram/sram.vvp";; \
	    verilator) command="$(BUILD)/gls/sram/obj/Vjsn_gls_sram_tb";; \
	  esac; \
	  verdict=$$(timeout 600 $$command < /dev/null 2>&1 | grep -E "^(PASS|FAIL) gls_sram" | head -n 1); \
	  [ -n "$$verdict" ] || verdict="FAIL gls_sram: no verdict"; \
	  echo "$$verdict ($$simulator)"; \
	  case "$$verdict" in PASS*) ;; *) failed=1;; esac; \
	done; \
	[ $$failed -eq 0 ]

# --------------------------------------------------------------------------
# Reset from unknown state, in Icarus
# --------------------------------------------------------------------------

# The netlist runs from unknown values with the PDK's cell models, read
# where they lie, and the project's SRAM models.
gls-reset:
	$(call GLS_NETLIST_CHECK,gls_reset)
	@command -v iverilog >/dev/null || { echo "FAIL gls_reset: iverilog not on PATH"; exit 1; }
	@$(GLS_MEASURE) -o $(GLS_WORK)/reset_compile.usage \
	  iverilog -g2012 -gno-specify -o $(GLS_WORK)/gls_reset.vvp -s gls_reset_tb \
	  -DJSN_GLS_TOP=$(GLS_TOP) \
	  $(GLS_NETLIST) $(CELL_MODELS)/sg13g2_stdcell.v $(CELL_MODELS)/sg13g2_udp.v $(GLS_SRAM) \
	  syn/gls_reset_tb.sv > $(GLS_WORK)/reset_compile.log 2>&1 || \
	  { echo "FAIL gls_reset: compile, see $(GLS_WORK)/reset_compile.log"; exit 1; }
	@$(call gls_usage,$(GLS_WORK)/reset_compile.usage,gls-reset compile)
	@$(GLS_MEASURE) -o $(GLS_WORK)/reset_run.usage timeout $(GLS_TIMEOUT) \
	  vvp -n $(GLS_WORK)/gls_reset.vvp > $(GLS_WORK)/gls_reset.log 2>&1 < /dev/null; \
	$(call gls_usage,$(GLS_WORK)/reset_run.usage,gls-reset run); \
	grep "^FIRST" $(GLS_WORK)/gls_reset.log; \
	verdict=$$(grep -E "^(PASS|FAIL) gls_reset" $(GLS_WORK)/gls_reset.log | head -n 1); \
	[ -n "$$verdict" ] || verdict="FAIL gls_reset: no verdict, see $(GLS_WORK)/gls_reset.log"; \
	echo "$$verdict"; \
	case "$$verdict" in PASS*) ;; *) exit 1;; esac

# --------------------------------------------------------------------------
# One top-level test on the netlist, in Verilator
# --------------------------------------------------------------------------

# dv/top/tb_top.sv is built with JSN_GLS, which puts the netlist behind
# dv/gls/jsn_gls_top.sv in place of jsn_top. The coverage binds reach
# inside jsn_top and are left out. GLS_CASE names the test, with its seed
# from the test list, and the pcap check reads its frames.
GLS_CASE     ?= depart_basic
GLS_ARGS     ?=
GLS_CPP_OPT  ?= -O0
GLS_SIM       = $(GLS_WORK)/obj/Vtb_top
GLS_CELLS     = $(GLS_WORK)/sg13g2_stdcell_verilator.v
GLS_DV_FILES := $(filter-out dv/top/jsn_tb_cover.sv,$(TOP_DV_FILES))

$(GLS_CELLS): dv/gls/verilator_cells.py
	@mkdir -p $(dir $@)
	$(PYTHON) dv/gls/verilator_cells.py $(CELL_MODELS)/sg13g2_stdcell.v $@

$(GLS_SIM): $(wildcard $(GLS_NETLIST)) $(GLS_CELLS) $(GLS_SRAM) dv/gls/jsn_gls_top.sv $(GLS_DV_FILES) \
    $(wildcard dv/top/tests/*.svh)
	$(call GLS_NETLIST_CHECK,gls_test)
	@echo "gls-test: Verilator build of $(GLS_NETLIST), log in $(GLS_WORK)/build.log"
	@$(GLS_MEASURE) -o $(GLS_WORK)/build.usage \
	  verilator --binary --timing --assert -j $(NPROC) --top-module tb_top \
	  -MAKEFLAGS OPT_FAST=$(GLS_CPP_OPT) -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0 \
	  --output-split 20000 --output-split-cfuncs 2000 \
	  -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN \
	  +define+JSN_GLS +define+JSN_GLS_NETLIST=$(GLS_TOP) --timescale 1ns/1ps -Mdir $(GLS_WORK)/obj \
	  rtl/core/jsn_pkg.sv $(GLS_CELLS) $(CELL_MODELS)/sg13g2_udp.v $(GLS_SRAM) $(GLS_NETLIST) \
	  dv/gls/jsn_gls_top.sv +incdir+dv/top $(GLS_DV_FILES) > $(GLS_WORK)/build.log 2>&1 || \
	  { echo "FAIL gls_test: Verilator build, see $(GLS_WORK)/build.log"; exit 1; }
	@$(call gls_usage,$(GLS_WORK)/build.usage,gls-test build)

gls-test: $(GLS_SIM)
	@mkdir -p $(GLS_WORK)/logs $(GLS_WORK)/pcap
	@rm -f $(GLS_WORK)/pcap/*.pcap $(GLS_WORK)/pcap/*.expect
	@name=$(GLS_CASE); log=$(GLS_WORK)/logs/$$name.log; \
	seed=$$(sed 's/#.*//' $(TOP_LIST) | awk -v name=$$name '$$1 == name {print $$2}'); \
	[ -n "$$seed" ] || { echo "FAIL gls_test: $$name is not in $(TOP_LIST)"; exit 1; }; \
	args=$$(sed 's/#.*//' $(TOP_LIST) | awk -v name=$$name '$$1 == name {$$1 = ""; $$2 = ""; print}'); \
	$(GLS_MEASURE) -o $(GLS_WORK)/logs/$$name.usage timeout $(GLS_TIMEOUT) $(GLS_SIM) \
	  +TEST=$$name +SEED=$$seed +PCAP_DIR=$(GLS_WORK)/pcap $$args $(GLS_ARGS) > $$log 2>&1 < /dev/null; \
	$(call gls_usage,$(GLS_WORK)/logs/$$name.usage,gls-test run of $$name); \
	verdict=$$(grep -E "^(PASS|FAIL) $$name" $$log | head -n 1); \
	[ -n "$$verdict" ] || verdict="FAIL $$name: no verdict, see $$log"; \
	echo "$$verdict (gate level)"; \
	log=$(GLS_WORK)/logs/pcap_check.log; \
	timeout $(TOP_TIMEOUT) $(PCAP_PYTHON) dv/top/check_pcap.py $(GLS_WORK)/pcap > $$log 2>&1 < /dev/null; \
	pcap=$$(grep -E "^(PASS|FAIL) pcap_check" $$log | head -n 1); \
	[ -n "$$pcap" ] || pcap="FAIL pcap_check: no verdict, see $$log"; \
	grep "^NOTE" $$log; \
	echo "$$pcap (gate level)"; \
	case "$$verdict" in PASS*) ;; *) exit 1;; esac; \
	case "$$pcap" in PASS*) ;; *) exit 1;; esac

# --------------------------------------------------------------------------
# Power of the routed units from replayed activity
# --------------------------------------------------------------------------

# The RTL testbench is built once more with dv/gls/jsn_power_trace.sv,
# which records the inputs of jsn_top and of the routed units at every
# clock edge. make power-trace runs the throughput test (full load) and
# idle_gates, whose idle window has the streams enabled without traffic or
# reports. Each unit's routed netlist then replays its trace in Icarus,
# dumps a VCD over a window of each run, and OpenSTA reports its power from
# the VCD and the routed parasitics.
POWER_WORK    = $(abspath $(BUILD)/power)
POWER_SIM     = $(POWER_WORK)/obj/Vtb_top
POWER_RUNS   := full:measure_throughput:20 idle:idle_gates:0
PNR_RESULTS  ?= /work/pnr_build/pnr
POWER_UNITS  ?= jsn_count_merge jsn_timebase
POWER_WINDOW ?= 4096

.PHONY: power-trace power

$(POWER_SIM): $(TOP_FILELIST) $(TOP_RTL) $(TOP_DV_FILES) dv/gls/jsn_power_trace.sv \
    $(wildcard dv/top/tests/*.svh)
	@mkdir -p $(POWER_WORK)/obj
	@$(GLS_MEASURE) -o $(POWER_WORK)/build.usage \
	  verilator --binary --timing -Wall --assert -j $(NPROC) --top-module tb_top $(TOP_OPT) $(TOP_XFLAGS) \
	  --timescale 1ns/1ps -Mdir $(POWER_WORK)/obj $(TOP_WAIVERS) -f $(TOP_FILELIST) +incdir+dv/top \
	  $(TOP_DV_FILES) dv/gls/jsn_power_trace.sv > $(POWER_WORK)/build.log 2>&1 || \
	  { echo "FAIL power_trace: Verilator build, see $(POWER_WORK)/build.log"; exit 1; }
	@$(call gls_usage,$(POWER_WORK)/build.usage,power-trace build)

# A run that fails leaves no trace to replay, so it fails the target.
power-trace: $(POWER_SIM)
	@failed=0; \
	for run in $(POWER_RUNS); do \
	  load=$${run%%:*}; rest=$${run#*:}; name=$${rest%%:*}; seed=$${rest#*:}; \
	  [ "$$seed" != 0 ] || seed=$$(sed 's/#.*//' $(TOP_LIST) | awk -v name=$$name '$$1 == name {print $$2}'); \
	  folder=$(POWER_WORK)/$$load; rm -rf $$folder; mkdir -p $$folder/pcap; \
	  seed=$${seed:-1}; \
	  args="+TEST=$$name +SEED=$$seed +PCAP_DIR=$$folder/pcap +POWER_TRACE=$$folder +WATCHDOG=4000000"; \
	  args="$$args $(call top_rand,$$seed)"; \
	  echo "RUN $$args" > $$folder/$$name.log; \
	  timeout $(TOP_TIMEOUT) $(POWER_SIM) $$args >> $$folder/$$name.log 2>&1 < /dev/null; \
	  verdict=$$(grep -E "^(PASS|FAIL) $$name" $$folder/$$name.log | head -n 1); \
	  [ -n "$$verdict" ] || verdict="FAIL $$name: no verdict, see $$folder/$$name.log"; \
	  echo "$$verdict ($$load load trace)"; \
	  case "$$verdict" in PASS*) ;; *) failed=1;; esac; \
	done; \
	[ $$failed -eq 0 ]

# Power at the typical corner (1.20 V, 25 C). A unit without a routed
# layout under PNR_RESULTS is printed as not measured and fails the target.
POWER_LIBERTY = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib \
  $(wildcard $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_*_bm_bist_typ_1p20V_25C.lib)

power:
	@command -v sta >/dev/null || { echo "FAIL power: sta (OpenSTA) not on PATH"; exit 1; }
	@test -d $(POWER_WORK)/full && test -d $(POWER_WORK)/idle || \
	  { echo "FAIL power: no traces in $(POWER_WORK), run make power-trace"; exit 1; }
	@set -o pipefail; $(PYTHON) dv/gls/power_replay.py --traces $(POWER_WORK) --pnr $(PNR_RESULTS) \
	  --work $(POWER_WORK)/units --window $(POWER_WINDOW) --liberty $(POWER_LIBERTY) \
	  --models $(CELL_MODELS)/sg13g2_stdcell.v $(CELL_MODELS)/sg13g2_udp.v $(abspath $(GLS_SRAM)) \
	  --units $(POWER_UNITS) | tee $(POWER_WORK)/units.txt
