# ==========================================================================
# pnr_repair.tcl : buffer limit of the flow's timing repair
# ==========================================================================

# Timing repair stops once it has added buffers for 20 % of the instances.
# A small unit whose inputs go straight to registers (the time of day in
# jsn_timebase) needs more for hold, because every input bit must wait out
# the insertion delay of the clock tree. The flow's repair call is wrapped
# to raise the limit, and the hold target itself is unchanged.
if {[info commands jsn_repair_timing_helper] eq ""} {
  rename repair_timing_helper jsn_repair_timing_helper
  proc repair_timing_helper {args} {
    jsn_repair_timing_helper {*}$args -max_buffer_percent 60
  }
}
