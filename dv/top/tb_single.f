-f rtl/build_single.f
-F rtl/common/models/models.f
-f dv/tb/tb.f
dv/tb/blx_eq_tap_bind.sv
+incdir+dv/top
dv/top/blx_top_tests_pkg.sv
dv/top/tb_top.sv
