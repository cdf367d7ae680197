rtl/common/jsn_ram_sp.sv
rtl/common/jsn_ram_1r1w.sv
rtl/common/jsn_clock_gate.sv
rtl/common/jsn_reset_sync.sv
rtl/common/jsn_fifo.sv
rtl/common/jsn_fifo_ram.sv
rtl/common/jsn_csum_tree.sv
rtl/common/jsn_skid.sv
