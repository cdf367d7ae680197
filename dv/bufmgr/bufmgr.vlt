`verilator_config
// ==========================================================================
// bufmgr.vlt : Verilator waivers for the buffer manager testbenches
// ==========================================================================

// jsn_pkg holds the constants of every unit, and one unit uses only some
lint_off -rule UNUSEDPARAM -file "*jsn_pkg.sv"

// The reference model keeps its classes in its package
lint_off -rule DECLFILENAME -file "*dv/bufmgr/jsn_bufmgr_ref_pkg.sv"

// Class members are reached through handles, which lint does not follow
lint_off -rule UNUSEDSIGNAL -file "*dv/bufmgr/jsn_bufmgr_ref_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/bufmgr/tb_bufmgr.sv"

// The monitor and the drivers keep the testbench's own state with blocking
// assignments in clocked processes and drive the DUT with nonblocking ones
lint_off -rule BLKSEQ -file "*dv/bufmgr/tb_bufmgr.sv"
lint_off -rule BLKSEQ -file "*dv/bufmgr/tb_bufmgr_ops.sv"

// Reset is driven from the clocked drivers and clears them asynchronously
lint_off -rule SYNCASYNCNET -file "*dv/bufmgr/tb_bufmgr.sv"

// The operation logic test builds only part of the unit, which leaves some package
// constants and outputs unused
lint_off -rule UNUSEDPARAM -file "*rtl/core/jsn_bufmgr_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/bufmgr/tb_bufmgr_ops.sv"
