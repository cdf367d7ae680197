`verilator_config
// ==========================================================================
// ingest.vlt : Verilator waivers for the ingest testbench
// ==========================================================================

// jsn_pkg holds the constants of every unit, and one unit uses only some
lint_off -rule UNUSEDPARAM -file "*jsn_pkg.sv"
