`verilator_config
// ==========================================================================
// stats.vlt : Verilator waivers for the statistics testbench
// ==========================================================================

// jsn_pkg holds the constants of every unit, and one unit uses only some
lint_off -rule UNUSEDPARAM -file "*jsn_pkg.sv"

// Drivers keep the testbench's own state with blocking assignments
lint_off -rule BLKSEQ -file "*dv/stats/tb_stats.sv"

// Reset is driven from the test tasks and clears the unit asynchronously
lint_off -rule SYNCASYNCNET -file "*dv/stats/tb_stats.sv"

// Counter indices, amounts and cycles are plain ints in the testbench
lint_off -rule WIDTHEXPAND -file "*dv/stats/tb_stats.sv"
lint_off -rule WIDTHTRUNC -file "*dv/stats/tb_stats.sv"

// The wrap test presets counters through the RAM arrays and valid flags
lint_off -rule MULTIDRIVEN -file "*dv/stats/tb_stats.sv"

// Plain int arguments of which the drivers use the low bits
lint_off -rule UNUSEDSIGNAL -file "*dv/stats/tb_stats.sv"
lint_off -rule MULTIDRIVEN -file "*rtl/core/jsn_stats_count.sv"
