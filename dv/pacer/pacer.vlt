`verilator_config
// ==========================================================================
// pacer.vlt : Verilator waivers for the pacer testbench
// ==========================================================================

// jsn_pkg holds the constants of every unit, and one unit uses only some
lint_off -rule UNUSEDPARAM -file "*jsn_pkg.sv"

// The stand-ins keep their state in variables updated in place each cycle
lint_off -rule BLKSEQ -file "*tb_pacer.sv"

// Stream and port numbers are plain ints, and some DUT outputs are unused
lint_off -rule UNUSEDSIGNAL -file "*tb_pacer.sv"

// Reset and one-off inputs are driven by the sequencer and the stand-ins
lint_off -rule MULTIDRIVEN -file "*tb_pacer.sv"
