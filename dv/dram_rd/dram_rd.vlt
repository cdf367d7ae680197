`verilator_config
// ==========================================================================
// dram_rd.vlt : Verilator waivers for the read engine testbench
// ==========================================================================

// jsn_pkg holds the constants of every unit, and one unit uses only some
lint_off -rule UNUSEDPARAM -file "*jsn_pkg.sv"

// Reference classes are local to the testbench module
lint_off -rule DECLFILENAME -file "*dv/dram_rd/tb_dram_rd.sv"

// The bus-functional models update the testbench's own reference state with
// blocking assignments in the clocked process, and drive the DUT with
// nonblocking ones. Reset is one of the DUT inputs driven there.
lint_off -rule BLKSEQ -file "*dv/dram_rd/tb_dram_rd.sv"
lint_off -rule SYNCASYNCNET -file "*dv/dram_rd/tb_dram_rd.sv"

// Class members are reached through handles, which lint does not follow,
// and helper arguments are wider than the fields they fill
lint_off -rule UNUSEDSIGNAL -file "*dv/dram_rd/tb_dram_rd.sv"
