rtl/blx_pkg.sv
-F rtl/common/common.f
-F rtl/ingest/ingest.f
-F rtl/common/models/models.f
dv/unit/sample_buf/tb_sample_buf.sv
