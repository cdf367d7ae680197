rtl/core/jsn_stats_bank.sv
rtl/core/jsn_stats_egress.sv
rtl/core/jsn_stats_merge.sv
rtl/core/jsn_stats.sv
