# ==========================================================================
# inflight.sby : reads in flight keep their slot
# ==========================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc boolector

[script]
read_slang -D FORMAL --top jsn_formal_inflight_top jsn_pkg.sv jsn_bufmgr_inflight.sv jsn_formal_env.sv jsn_formal_inflight_top.sv jsn_formal_inflight.sv
prep -top jsn_formal_inflight_top

[files]
../../rtl/core/jsn_pkg.sv
../../rtl/core/jsn_bufmgr_inflight.sv
jsn_formal_env.sv
jsn_formal_inflight_top.sv
jsn_formal_inflight.sv
