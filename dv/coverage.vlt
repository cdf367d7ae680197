`verilator_config
// ==========================================================================
// coverage.vlt : line coverage of the RTL only
// ==========================================================================

// Testbenches, models and property modules carry no line points, because
// only the RTL is measured and their points made the top-level build
// several times larger. Cover properties are user coverage and stay.
coverage_off -file "*dv/*"

// The line points in the port loop of lead_allowed keep Verilator from
// splitting the vector by bit, so the bits that depend on other ports'
// leads are seen as a loop. The bits form no loop, and the build without
// coverage reports none.
lint_off -rule UNOPTFLAT -file "*rtl/core/jsn_dram_rd.sv" -match "*lead_allowed*"

// The same holds for lead_next, the next burst length of each retransmit
// area, which the burst cut of the other port's lead reaches through the
// per-port arrays. Yosys finds no loop in make elab.
lint_off -rule UNOPTFLAT -file "*rtl/core/jsn_dram_rd.sv" -match "*lead_next*"
