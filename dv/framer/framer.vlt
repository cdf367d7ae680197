`verilator_config
// ==========================================================================
// framer.vlt : Verilator waivers for the framer testbench
// ==========================================================================

// jsn_pkg holds the constants of every unit, and one unit uses only some
lint_off -rule UNUSEDPARAM -file "*jsn_pkg.sv"

// The frame record class is local to the testbench module
lint_off -rule DECLFILENAME -file "*dv/framer/tb_framer.sv"

// The drivers and the monitor update the testbench's own reference state
// with blocking assignments in clocked processes, and reset is one of the
// inputs they drive
lint_off -rule BLKSEQ -file "*dv/framer/tb_framer.sv"
lint_off -rule SYNCASYNCNET -file "*dv/framer/tb_framer.sv"

// Class members are reached through handles, which lint does not follow
lint_off -rule UNUSEDSIGNAL -file "*dv/framer/tb_framer.sv"

// With the parity encoder in the build, Verilator reports the testbench's
// own header_bytes and count as hidden by the unit's local names, which are
// in other scopes
lint_off -rule VARHIDDEN -file "*rtl/core/jsn_framer_hdr.sv" -match "*header_bytes*"
lint_off -rule VARHIDDEN -file "*rtl/common/jsn_csum_tree.sv" -match "*count*"
