rtl/core/jsn_retx_pkg.sv
rtl/core/jsn_retx_word.sv
rtl/core/jsn_retx_window.sv
rtl/core/jsn_retx.sv
