rtl/blx_pkg.sv
-F rtl/common/common.f
dv/unit/common_init_seq/tb_common_init_seq.sv
