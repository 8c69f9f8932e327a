rtl/blx_pkg.sv
-F rtl/common/common.f
dv/unit/common_axis_checker/tb_common_axis_checker.sv
