# ==========================================================================
# events.sby : event queue exactly-once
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
read_slang -D FORMAL --top jsn_formal_events_top jsn_pkg.sv jsn_regs_events.sv jsn_formal_env.sv jsn_formal_events_top.sv jsn_formal_events.sv
prep -top jsn_formal_events_top

[files]
../../rtl/core/jsn_pkg.sv
../../rtl/core/jsn_regs_events.sv
jsn_formal_env.sv
jsn_formal_events_top.sv
jsn_formal_events.sv
