rtl/ingest/bt_ingest_pkg.sv
rtl/ingest/bt_ingest_issue.sv
rtl/ingest/bt_ingest_stream.sv
rtl/ingest/bt_ingest.sv
