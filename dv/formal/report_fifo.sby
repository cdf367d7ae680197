# ==========================================================================
# report_fifo.sby : report FIFO exactly-once
# ==========================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc boolector

[script]
read_slang -D FORMAL --top jsn_formal_report_fifo_top jsn_pkg.sv jsn_ram_1r1w.sv jsn_fifo.sv jsn_fifo_ram.sv jsn_report_fifo.sv jsn_formal_env.sv jsn_formal_report_fifo_top.sv jsn_formal_report_fifo.sv
prep -top jsn_formal_report_fifo_top

[files]
../../rtl/core/jsn_pkg.sv
../../rtl/common/jsn_ram_1r1w.sv
../../rtl/common/jsn_fifo.sv
../../rtl/common/jsn_fifo_ram.sv
../../rtl/core/jsn_report_fifo.sv
jsn_formal_env.sv
jsn_formal_report_fifo_top.sv
jsn_formal_report_fifo.sv
