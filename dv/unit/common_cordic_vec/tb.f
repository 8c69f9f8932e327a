rtl/blx_pkg.sv
-F rtl/common/common.f
dv/unit/common_cordic_vec/cordic_model.sv
dv/unit/common_cordic_vec/tb_common_cordic_vec.sv
