# ==========================================================================
# constraints.sdc : clock and port timing of jsn_top
# ==========================================================================

# --------------------------------------------------------------------------
# Clock
# --------------------------------------------------------------------------

set clk_period 15.625

create_clock -name clk -period $clk_period [get_ports clk]

# --------------------------------------------------------------------------
# Port groups
# --------------------------------------------------------------------------

set data_inputs  [all_inputs -no_clocks]
set data_outputs [all_outputs]

# --------------------------------------------------------------------------
# Drive and load
# --------------------------------------------------------------------------

# Neighbouring blocks drive each input through a 4x buffer
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs

# Four receiver pins and a short route, in pF
set_load 0.006 $data_outputs

# --------------------------------------------------------------------------
# Input delays
# --------------------------------------------------------------------------

# Every source is a register in a neighbouring block (AXI4 and AXI4-Stream
# with register slices at the boundary, the APB4 bridge, the time-of-day
# counter, and for a unit under jsn_top the reset synchronizer). 4.0 ns covers its clock-to-output at the slow corner and a route
# of up to a few millimetres across the die, and leaves three quarters of
# the period inside the block.
set_input_delay -max 4.0 -clock clk $data_inputs

# The earliest change is the fastest clock-to-output of that register at the
# fast corner, about 0.1 ns, with no route delay credited.
set_input_delay -min 0.1 -clock clk $data_inputs

# --------------------------------------------------------------------------
# Output delays
# --------------------------------------------------------------------------

# Every load is a register in a neighbouring block. 4.0 ns covers the route
# to it and its setup time at the slow corner.
set_output_delay -max 4.0 -clock clk $data_outputs

# The receiving register needs the old value held 0.1 ns past the edge, its
# hold time, with no route delay credited.
set_output_delay -min -0.1 -clock clk $data_outputs

# --------------------------------------------------------------------------
# Port guard
# --------------------------------------------------------------------------

# An engine reset hands the pins to the port guard without a clock edge, so
# the path from rst_n through the guard's select to the outputs is bounded
# on its own. One period keeps the switch-over inside the cycle in which the
# reset is asserted.
set engine_reset [get_ports -quiet rst_n]
if {[llength $engine_reset] > 0} {
  set_max_delay $clk_period -from $engine_reset -to [all_outputs]
}
