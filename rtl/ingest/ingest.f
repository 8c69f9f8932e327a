blx_ingest.sv
blx_sample_buf.sv
blx_ingest_checker.sv
blx_sample_buf_checker.sv
blx_ingest_bind.sv
