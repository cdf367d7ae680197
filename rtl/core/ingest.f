rtl/core/jsn_ingest_stage.sv
rtl/core/jsn_ingest_write.sv
rtl/core/jsn_ingest.sv
rtl/core/jsn_ingest_skid.sv
