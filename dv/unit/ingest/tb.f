rtl/blx_pkg.sv
-F rtl/common/common.f
-F rtl/ingest/ingest.f
dv/unit/ingest/tb_ingest.sv
