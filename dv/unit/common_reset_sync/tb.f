rtl/blx_pkg.sv
-F rtl/common/common.f
dv/unit/common_reset_sync/tb_common_reset_sync.sv
