rtl/core/jsn_report_rx_swq.sv
rtl/core/jsn_report_rx.sv
rtl/core/jsn_report_fifo.sv
