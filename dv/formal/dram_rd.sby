# ==========================================================================
# dram_rd.sby : read data order in the read engine
# ==========================================================================

# The payload RAM is replaced by jsn_formal_ram_1r1w, which stores only the
# address tags that the property compares. The depth is bounded by the
# solver time, which grows threefold to fivefold per cycle beyond ten.

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 12

[engines]
bmc: abc bmc3
cover: smtbmc boolector

[script]
read_slang -D FORMAL --top jsn_formal_dram_rd_top jsn_pkg.sv jsn_formal_ram_1r1w.sv jsn_dram_rd_reader.sv jsn_dram_rd_buffer.sv jsn_dram_rd.sv jsn_formal_env.sv jsn_formal_dram_rd_top.sv jsn_formal_dram_rd.sv
prep -top jsn_formal_dram_rd_top
flatten
opt -full
opt_mem
opt_clean -purge

[files]
../../rtl/core/jsn_pkg.sv
jsn_formal_ram_1r1w.sv
../../rtl/core/jsn_dram_rd_reader.sv
../../rtl/core/jsn_dram_rd_buffer.sv
../../rtl/core/jsn_dram_rd.sv
jsn_formal_env.sv
jsn_formal_dram_rd_top.sv
jsn_formal_dram_rd.sv
