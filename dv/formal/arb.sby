# ==========================================================================
# arb.sby : arbiter register wait bound
# ==========================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc boolector

[script]
read_slang -D FORMAL --top jsn_formal_arb_top jsn_pkg.sv jsn_bufmgr_pkg.sv jsn_bufmgr_arb.sv jsn_formal_env.sv jsn_formal_arb_top.sv jsn_formal_arb.sv
prep -top jsn_formal_arb_top

[files]
../../rtl/core/jsn_pkg.sv
../../rtl/core/jsn_bufmgr_pkg.sv
../../rtl/core/jsn_bufmgr_arb.sv
jsn_formal_env.sv
jsn_formal_arb_top.sv
jsn_formal_arb.sv
