# ==========================================================================
# elab_report_rx.tcl : Yosys structural checks of the report units
# ==========================================================================
# Elaborates both parsers and the report FIFO in the full-size
# configuration and fails on any latch, combinational loop, and undriven or
# multiply driven net.

yosys -import

read_slang --top lint_report_rx -f rtl/common/common.f rtl/core/jsn_pkg.sv \
  -f rtl/core/report_rx.f dv/report_rx/lint_report_rx.sv
hierarchy -check -top lint_report_rx
yosys proc
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
flatten
opt_clean
check -assert
