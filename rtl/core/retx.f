rtl/core/jsn_retx_pkg.sv
rtl/core/jsn_retx_word.sv
rtl/core/jsn_retx_access.sv
rtl/core/jsn_retx_context.sv
rtl/core/jsn_retx_outputs.sv
rtl/core/jsn_retx_records.sv
rtl/core/jsn_retx_step.sv
rtl/core/jsn_retx_window.sv
rtl/core/jsn_retx.sv
