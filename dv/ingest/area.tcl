# ==========================================================================
# area.tcl : standard-cell area of jsn_ingest at full size
# ==========================================================================

yosys -import

set lib $::env(JSN_STDCELL_LIB)

read_verilog -sv dv/ingest/macro_stubs.v
read_slang -D JSN_SRAM_MACROS -D SYNTHESIS --top jsn_ingest rtl/core/jsn_pkg.sv \
  -f rtl/common/common.f -f rtl/core/ingest.f
synth -top jsn_ingest -flatten
dfflibmap -liberty $lib
abc -liberty $lib
opt_clean
tee -o $::env(JSN_AREA_REPORT) stat -liberty $lib
