rtl/core/jsn_stats_bank.sv
rtl/core/jsn_stats_count.sv
rtl/core/jsn_stats_egress.sv
rtl/core/jsn_stats.sv
