`verilator_config
// ==========================================================================
// regs.vlt : Verilator waivers for the register unit testbenches
// ==========================================================================

// jsn_pkg holds the constants of every unit, and one unit uses only some
lint_off -rule UNUSEDPARAM -file "*jsn_pkg.sv"

// Testbench tasks take whole-word arguments and callers drop outputs they
// do not check
lint_off -rule UNUSEDSIGNAL -file "*dv/regs/tb_*.sv"

// The time base testbench builds from the register unit's file list, and
// none of its modules uses jsn_regs_pkg
lint_off -rule UNUSEDPARAM -file "*jsn_regs_pkg.sv"
