rtl/blx_pkg.sv
-F rtl/common/common.f
dv/unit/common_rr_arbiter/arbiter_harness.sv
dv/unit/common_rr_arbiter/tb_common_rr_arbiter.sv
