rtl/core/jsn_ingest.sv
