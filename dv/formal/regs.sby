# ==========================================================================
# regs.sby : APB wait-state bounds
# ==========================================================================

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 60
cover: mode cover
cover: depth 40

[engines]
bmc: abc bmc3
cover: smtbmc boolector

[script]
read_slang -D FORMAL --top jsn_formal_regs_top jsn_pkg.sv jsn_ram_1r1w.sv jsn_ram_sp.sv jsn_fifo.sv jsn_timebase.sv jsn_regs_pkg.sv jsn_regs_global.sv jsn_regs_path.sv jsn_regs_events.sv jsn_regs_decode.sv jsn_regs.sv jsn_formal_env.sv jsn_formal_regs_top.sv jsn_formal_regs.sv
prep -top jsn_formal_regs_top

[files]
../../rtl/core/jsn_pkg.sv
../../rtl/common/jsn_ram_1r1w.sv
../../rtl/common/jsn_ram_sp.sv
../../rtl/common/jsn_fifo.sv
../../rtl/core/jsn_timebase.sv
../../rtl/core/jsn_regs_pkg.sv
../../rtl/core/jsn_regs_global.sv
../../rtl/core/jsn_regs_path.sv
../../rtl/core/jsn_regs_events.sv
../../rtl/core/jsn_regs_decode.sv
../../rtl/core/jsn_regs.sv
jsn_formal_env.sv
jsn_formal_regs_top.sv
jsn_formal_regs.sv
