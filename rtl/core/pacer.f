rtl/core/jsn_pacer_pkg.sv
rtl/core/jsn_pacer_rr.sv
rtl/core/jsn_pacer_mode.sv
rtl/core/jsn_pacer_count.sv
rtl/core/jsn_pacer_state.sv
rtl/core/jsn_pacer_recip.sv
rtl/core/jsn_pacer_sched.sv
rtl/core/jsn_pacer_place.sv
rtl/core/jsn_pacer_wheel.sv
rtl/core/jsn_pacer_ready.sv
rtl/core/jsn_pacer_port.sv
rtl/core/jsn_pacer_fetch.sv
rtl/core/jsn_pacer_parity.sv
rtl/core/jsn_pacer_split.sv
rtl/core/jsn_pacer.sv
rtl/core/jsn_pathrate_law.sv
rtl/core/jsn_pathrate.sv
