`verilator_config
// ==========================================================================
// port_guard.vlt : Verilator waivers for the port guard testbench
// ==========================================================================

// jsn_pkg holds the constants of every unit, and one unit uses only some
lint_off -rule UNUSEDPARAM -file "*jsn_pkg.sv"

// Record classes and types are local to the testbench module
lint_off -rule DECLFILENAME -file "*dv/port_guard/tb_port_guard.sv"

// The models keep their own state with blocking assignments in clocked
// processes and drive the DUT with nonblocking ones. The engine stand-in is
// reset by the guard's engine reset and reads it as data.
lint_off -rule BLKSEQ -file "*dv/port_guard/tb_port_guard.sv"
lint_off -rule SYNCASYNCNET -file "*dv/port_guard/tb_port_guard.sv"

// Record fields and pin values are read only in part by the checks
lint_off -rule UNUSEDSIGNAL -file "*dv/port_guard/tb_port_guard.sv"

// Reset pulses fall and rise at delays drawn at run time
lint_off -rule ZERODLY -file "*dv/port_guard/tb_port_guard.sv"
