# ==========================================================================
# pnr_report.tcl : per-corner summary of a routed unit
# ==========================================================================

# Sourced by the flow's final report step (POST_FINAL_REPORT_TCL), with the
# extracted parasitics of the routed unit loaded.

set block [ord::get_db_block]
set summary_path $::env(REPORTS_DIR)/6_units.rpt

# --------------------------------------------------------------------------
# Cells and area
# --------------------------------------------------------------------------

set physical_only [find_physical_only_masters]
set cells 0
set macros 0
set cell_area 0.0
set units_per_micron [$block getDbUnitsPerMicron]
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if {[lsearch -exact $physical_only [$master getName]] >= 0} {
    continue
  }
  set area [expr {double([$master getWidth]) * [$master getHeight] / $units_per_micron / $units_per_micron}]
  set cell_area [expr {$cell_area + $area}]
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
}

set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $units_per_micron / $units_per_micron}]

# --------------------------------------------------------------------------
# Routing
# --------------------------------------------------------------------------

# A signal net with two or more pins and no wire is unrouted
set routed_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  } else {
    incr routed_nets
  }
}

# --------------------------------------------------------------------------
# Summary for syn/report.py
# --------------------------------------------------------------------------

set summary [open $summary_path w]
puts $summary "jsn-pnr-summary 1"
puts $summary "design\t$::env(DESIGN_NAME)"
puts $summary "period\t[get_property [get_clocks clk] period]"
puts $summary "cells\t$cells"
puts $summary "macros\t$macros"
puts $summary [format "area\t%.1f" $cell_area]
puts $summary [format "core_area\t%.1f" $core_area]
puts $summary "routed_nets\t$routed_nets"
puts $summary "unrouted_nets\t$unrouted_nets"

puts $summary "\[timing\]"
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    set worst [sta::worst_slack -corner $corner -$check]
    set total [sta::total_negative_slack -corner $corner -$check]
    set path [lindex [find_timing_paths -path_delay $check -corner $corner \
      -group_path_count 1 -endpoint_path_count 1 -sort_by_slack] 0]
    if {$path eq ""} {
      set startpoint "-"
      set endpoint "-"
    } else {
      set startpoint [get_full_name [get_property $path startpoint]]
      set endpoint [get_full_name [get_property $path endpoint]]
    }
    puts $summary [format "%s\t%s\t%.3f\t%.3f\t%s\t%s" $corner \
      [expr {$check eq "max" ? "setup" : "hold"}] $worst $total $startpoint $endpoint]
  }
}
puts $summary "\[end\]"
close $summary

# Worst paths of each corner, for the path of a finding
sta::redirect_file_begin $::env(REPORTS_DIR)/6_units_paths.rpt
foreach corner $::env(CORNERS) {
  puts "Corner $corner"
  report_checks -path_delay max -corner $corner -group_path_count 5 -endpoint_path_count 1 \
    -fields {fanout cap slew input_pins} -digits 3
  report_checks -path_delay min -corner $corner -group_path_count 5 -endpoint_path_count 1 \
    -fields {fanout cap slew input_pins} -digits 3
}
sta::redirect_file_end
