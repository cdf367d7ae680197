rtl/core/jsn_bufmgr_pkg.sv
rtl/core/jsn_bufmgr_age.sv
rtl/core/jsn_bufmgr_ops.sv
rtl/core/jsn_bufmgr_inflight.sv
rtl/core/jsn_bufmgr_cfg.sv
rtl/core/jsn_bufmgr_arb.sv
rtl/core/jsn_bufmgr_bind.sv
rtl/core/jsn_bufmgr_walk.sv
rtl/core/jsn_bufmgr_group.sv
rtl/core/jsn_bufmgr_bound.sv
rtl/core/jsn_bufmgr_hold.sv
rtl/core/jsn_bufmgr_out.sv
rtl/core/jsn_bufmgr.sv
