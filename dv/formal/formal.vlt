`verilator_config
// ==========================================================================
// formal.vlt : Verilator waivers for the bound property modules
// ==========================================================================

// A property module takes every signal its proof reads, and the simulation
// form uses only some of them
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/jsn_formal_*.sv"
lint_off -rule UNUSEDPARAM -file "*dv/formal/jsn_formal_*.sv"

// Ghost state follows the unit's own reset
lint_off -rule SYNCASYNCNET -file "*dv/formal/jsn_formal_*.sv"
