`verilator_config
// ==========================================================================
// coverage.vlt : line coverage of the RTL only
// ==========================================================================

// Testbenches, models and property modules carry no line points, because
// only the RTL is measured and their points made the top-level build
// several times larger. Cover properties are user coverage and stay.
coverage_off -file "*dv/*"
