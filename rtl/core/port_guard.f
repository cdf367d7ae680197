rtl/core/jsn_port_guard.sv
