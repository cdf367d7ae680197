rtl/core/jsn_ingest_stage.sv
rtl/core/jsn_ingest.sv
