rtl/blx_pkg.sv
-F rtl/common/common.f
dv/unit/common_sync_fifo/fifo_harness.sv
dv/unit/common_sync_fifo/tb_common_sync_fifo.sv
