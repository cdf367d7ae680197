`verilator_config
// ==========================================================================
// lint.vlt : Verilator lint waivers, each with its reason
// ==========================================================================

// jsn_pkg holds the constants of every unit and of software, and one build
// uses only some of them
lint_off -rule UNUSEDPARAM -file "*jsn_pkg.sv"

// The synchronizer's last stage drives every asynchronous reset of the
// block, and its own stages are clocked by design
lint_off -rule SYNCASYNCNET -file "*jsn_reset_sync.sv"
