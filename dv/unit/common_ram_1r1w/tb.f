+define+BLX_RAM_COLLISION_TEST
rtl/blx_pkg.sv
-F rtl/common/common.f
-F rtl/common/models/models.f
dv/unit/common_ram_1r1w/ram_1r1w_harness.sv
dv/unit/common_ram_1r1w/tb_common_ram_1r1w.sv
