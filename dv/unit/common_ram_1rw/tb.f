+define+BLX_USE_MACROS
rtl/blx_pkg.sv
-F rtl/common/common.f
-F rtl/common/models/models.f
dv/unit/common_ram_1rw/ram_1rw_harness.sv
dv/unit/common_ram_1rw/tb_common_ram_1rw.sv
