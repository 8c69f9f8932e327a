rtl/blx_pkg.sv
-F rtl/common/common.f
dv/unit/common_axil_checker/tb_common_axil_checker.sv
