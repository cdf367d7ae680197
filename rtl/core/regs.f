rtl/core/jsn_timebase.sv
rtl/core/jsn_regs_pkg.sv
rtl/core/jsn_regs_global.sv
rtl/core/jsn_regs_path.sv
rtl/core/jsn_regs_events.sv
rtl/core/jsn_regs_decode.sv
rtl/core/jsn_regs.sv
