# ==========================================================================
# dram_rd.sby : read data order in the read engine
# ==========================================================================

# held out: did not finish its first BMC step in 39 minutes at the formal size

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 24

[engines]
bmc: smtbmc boolector
cover: smtbmc boolector

[script]
read_slang -D FORMAL --top jsn_formal_dram_rd_top jsn_pkg.sv jsn_ram_1r1w.sv jsn_dram_rd_buffer.sv jsn_dram_rd.sv jsn_formal_env.sv jsn_formal_dram_rd_top.sv jsn_formal_dram_rd.sv
prep -top jsn_formal_dram_rd_top

[files]
../../rtl/core/jsn_pkg.sv
../../rtl/common/jsn_ram_1r1w.sv
../../rtl/core/jsn_dram_rd_buffer.sv
../../rtl/core/jsn_dram_rd.sv
jsn_formal_env.sv
jsn_formal_dram_rd_top.sv
jsn_formal_dram_rd.sv
