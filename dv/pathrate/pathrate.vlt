`verilator_config
// ==========================================================================
// pathrate.vlt : Verilator waivers for the path rate testbench
// ==========================================================================

// jsn_pkg holds the constants of every unit, and one unit uses only some
lint_off -rule UNUSEDPARAM -file "*jsn_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*dv/tlm/jsn_tlm_rate_pkg.sv"

// The model keeps its own package name
lint_off -rule DECLFILENAME -file "*dv/tlm/jsn_tlm_rate_pkg.sv"

// Drivers keep the testbench's own state with blocking assignments
lint_off -rule BLKSEQ -file "*dv/pathrate/tb_pathrate.sv"

// Port and token outputs the law tests do not look at
lint_off -rule UNUSEDSIGNAL -file "*dv/pathrate/tb_pathrate.sv"

// Reset is driven from the test tasks and clears the unit asynchronously
lint_off -rule SYNCASYNCNET -file "*dv/pathrate/tb_pathrate.sv"

// Paths, offsets and rates are plain ints in the testbench
lint_off -rule WIDTHEXPAND -file "*dv/pathrate/tb_pathrate.sv"
lint_off -rule WIDTHTRUNC -file "*dv/pathrate/tb_pathrate.sv"
