# ==========================================================================
# place_macros.tcl : SRAM macros in two columns, pins facing down
# ==========================================================================

# JSN_MACRO_GRID gives the x of the left and right columns, the y of the
# lowest row, the row pitch and the number of macros in the left column,
# all in um. The macros are taken in the order of their row and column
# indices and fill the left column from the bottom, then the right one.
# Every macro is placed in R0, with its pins on its lower edge, so each
# channel between two rows holds the pins of one macro only.

lassign $::env(JSN_MACRO_GRID) left_x right_x bottom pitch left_rows

# --------------------------------------------------------------------------
# Macros in index order
# --------------------------------------------------------------------------

set macros {}
foreach inst [[ord::get_db_block] getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  if {![regexp {g_row\\?\[(\d+)\\?\]\.g_column\\?\[(\d+)\\?\]} $name -> row column]} {
    utl::error FLW 1 "place_macros.tcl: no row and column index in $name"
  }
  lappend macros [list $row $column $name]
}
set macros [lsort -integer -index 1 $macros]
set macros [lsort -integer -index 0 $macros]

if {[llength $macros] > 2 * $left_rows} {
  utl::error FLW 2 "place_macros.tcl: [llength $macros] macros do not fit two columns of $left_rows"
}

# --------------------------------------------------------------------------
# Placement
# --------------------------------------------------------------------------

set index 0
foreach macro $macros {
  if {$index < $left_rows} {
    set x    $left_x
    set slot $index
  } else {
    set x    $right_x
    set slot [expr {$index - $left_rows}]
  }
  set y [expr {$bottom + $pitch * $slot}]
  place_macro -macro_name [lindex $macro 2] -location [list $x $y] -orientation R0
  incr index
}
