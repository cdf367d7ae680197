# ==========================================================================
# unit_timing.tcl : one unit's netlist, buffered, timed at the slow corner
# ==========================================================================

foreach lef [concat $::env(JSN_TECH_LEF) $::env(JSN_SC_LEF) $::env(JSN_MACRO_LEFS)] {
  read_lef $lef
}
foreach library $::env(JSN_STA_LIBS) {
  read_liberty $library
}
read_verilog $::env(JSN_STA_NETLIST)
link_design $::env(JSN_STA_TOP)
read_sdc $::env(JSN_STA_SDC)

set directory $::env(JSN_STA_DIR)
set report [open $directory/unit.rpt w]
puts $report "jsn-unit-timing 1"
puts $report "unit\t$::env(JSN_STA_TOP)"
puts $report "size\t$::env(JSN_STA_SIZE)"

# --------------------------------------------------------------------------
# Cells by kind
# --------------------------------------------------------------------------

# Library cells grouped by function, drive strength dropped
set kinds [dict create]
set total_area 0.0
set flop_count 0
set macro_count 0
foreach cell [get_cells *] {
  set reference [get_property $cell ref_name]
  set library_cell [get_lib_cells -quiet */$reference]
  if {[llength $library_cell] != 1} {
    error "no single Liberty cell for $reference"
  }
  set area [get_property $library_cell area]
  set total_area [expr {$total_area + $area}]
  if {[get_property $library_cell is_memory]} {
    set kind macro
    incr macro_count
  } else {
    regsub {^sg13g2_} $reference {} kind
    regsub {_[0-9]+$} $kind {} kind
  }
  if {![dict exists $kinds $kind]} {
    dict set kinds $kind [list 0 0.0]
  }
  lassign [dict get $kinds $kind] count kind_area
  dict set kinds $kind [list [expr {$count + 1}] [expr {$kind_area + $area}]]
}
set flop_count [llength [all_registers -cells -edge_triggered]]

puts $report "cells\t[llength [get_cells *]]"
puts $report "flops\t$flop_count"
puts $report "macros\t$macro_count"
puts $report [format "area\t%.1f" $total_area]
puts $report "\[kinds\]"
foreach kind [lsort [dict keys $kinds]] {
  lassign [dict get $kinds $kind] count kind_area
  puts $report [format "%s\t%d\t%.1f" $kind $count $kind_area]
}

# --------------------------------------------------------------------------
# Timing before and after buffering
# --------------------------------------------------------------------------

# The reset is a register output in the chip and is buffered as a tree at
# placement, so it is taken out of setup timing here, as in make synth.
sta::set_recovery_removal_checks_enabled 0
set reset_ports [get_ports -quiet rst_n]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}

puts $report [format "wns_unbuffered\t%.3f" [sta::time_sta_ui [sta::worst_slack_cmd max]]]

# Ports are buffered and fanout is capped, because repair_design leaves a
# net driven by a port alone and sizes by slew, which an unplaced net of
# a thousand loads can meet through one strong driver.
initialize_floorplan -die_area $::env(JSN_DIE_AREA) -core_area $::env(JSN_CORE_AREA) \
  -site $::env(JSN_SITE)
set_max_fanout 24 [current_design]
buffer_ports -inputs -outputs
repair_design

puts $report [format "wns_buffered\t%.3f" [sta::time_sta_ui [sta::worst_slack_cmd max]]]
puts $report [format "tns_buffered\t%.3f" [sta::time_sta_ui [sta::total_negative_slack_cmd max]]]

# Every failing endpoint with its worst path's start, worst first
set failing 0
set endpoints [open $directory/endpoints.rpt w]
foreach path_end [find_timing_paths -path_delay max -slack_max 0 \
    -group_path_count 100000000 -endpoint_path_count 1 -sort_by_slack] {
  incr failing
  puts $endpoints [format "%.3f\t%s\t%s" [get_property $path_end slack] \
    [get_full_name [get_property $path_end endpoint]] \
    [get_full_name [get_property $path_end startpoint]]]
}
close $endpoints
puts $report "failing_endpoints\t$failing"
puts $report "\[end\]"
close $report

sta::redirect_file_begin $directory/paths.rpt
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 3
sta::redirect_file_end
