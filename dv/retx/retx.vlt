`verilator_config
// ==========================================================================
// retx.vlt : Verilator waivers for the retransmit scheduler testbench
// ==========================================================================

// jsn_pkg holds the constants of every unit, and one unit uses only some
lint_off -rule UNUSEDPARAM -file "*jsn_pkg.sv"

// The reference model keeps its classes in its package
lint_off -rule DECLFILENAME -file "*dv/retx/jsn_retx_ref_pkg.sv"

// Class members are reached through handles, which lint does not follow
lint_off -rule UNUSEDSIGNAL -file "*dv/retx/jsn_retx_ref_pkg.sv"
lint_off -rule UNDRIVEN -file "*dv/retx/jsn_retx_ref_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/retx/tb_retx.sv"

// The monitor keeps the testbench's own state with blocking assignments in
// its clocked process and drives the unit with nonblocking ones
lint_off -rule BLKSEQ -file "*dv/retx/tb_retx.sv"
lint_off -rule BLKSEQ -file "*dv/retx/tb_retx_tests.svh"

// Reset is driven from the test tasks and clears the unit asynchronously
lint_off -rule SYNCASYNCNET -file "*dv/retx/tb_retx.sv"

// The testbench indexes its arrays with the unit's port fields and mixes
// 32-bit and 64-bit cycle arithmetic on purpose
lint_off -rule WIDTHEXPAND -file "*dv/retx/*"
lint_off -rule WIDTHTRUNC -file "*dv/retx/*"
