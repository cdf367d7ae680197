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
# Engine reset
# --------------------------------------------------------------------------

# rst_n is asynchronous to clk and reaches only the first stage of the port
# guard's two-stage synchronizer, so its input delay has no meaning and the
# path is not timed. The engine reset, the guard's select and the pins start
# at registers behind the synchronizer and are timed as data paths.
set engine_reset [get_ports -quiet rst_n]
if {[llength $engine_reset] > 0} {
  set_false_path -from $engine_reset
}
