`verilator_config
// ==========================================================================
// report_rx.vlt : Verilator waivers for the report parser testbench
// ==========================================================================

// jsn_pkg holds the constants of every unit, and one unit uses only some
lint_off -rule UNUSEDPARAM -file "*jsn_pkg.sv"

// The frame and report records are classes local to the testbench module
lint_off -rule DECLFILENAME -file "*dv/report_rx/tb_report_rx.sv"

// The drivers and monitors update the testbench's own reference state with
// blocking assignments in clocked processes, and reset is one of the inputs
// they drive
lint_off -rule BLKSEQ -file "*dv/report_rx/tb_report_rx.sv"
lint_off -rule SYNCASYNCNET -file "*dv/report_rx/tb_report_rx.sv"

// Class members are reached through handles, which lint does not follow
lint_off -rule UNUSEDSIGNAL -file "*dv/report_rx/tb_report_rx.sv"
