-f rtl/common/common.f
rtl/core/jsn_pkg.sv
-f rtl/core/regs.f
-f rtl/core/ingest.f
-f rtl/core/bufmgr.f
-f rtl/core/dram_rd.f
-f rtl/core/pacer.f
-f rtl/core/framer.f
-f rtl/core/report_rx.f
-f rtl/core/retx.f
-f rtl/core/port_guard.f
-f rtl/core/stats.f
rtl/core/jsn_count_merge.sv
rtl/core/jsn_top.sv
