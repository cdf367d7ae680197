rtl/core/jsn_stats.sv
