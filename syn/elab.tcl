# ==========================================================================
# elab.tcl : Yosys structural checks of the whole design
# ==========================================================================
# Reads the full-size design, elaborates it and fails on any latch outside
# the clock gate wrapper, any combinational loop, and any undriven or
# multiply driven net.

yosys -import

read_slang --top jsn_top -f rtl/core/jsn_top.f
hierarchy -check -top jsn_top
yosys proc

# Latches: only the clock gate's latch is intended
# read_slang inlines the wrapper, so the gate's latch is known by its output
set latch_cells [tee -q -s result.string select -list t:\$dlatch t:\$adlatch t:\$dlatchsr %u %u \
                   w:*u_gate.enable_latched %x:+\[Q\] %d]
set unintended {}
foreach cell [split $latch_cells "\n"] {
  set cell [string trim $cell]
  if {$cell eq ""} { continue }
  if {[string match "jsn_clock_gate*" $cell]} { continue }
  lappend unintended $cell
}
if {[llength $unintended] > 0} {
  log "Unintended latches: $unintended"
  error "elab: unintended latch"
}

flatten
opt_clean
check -assert
