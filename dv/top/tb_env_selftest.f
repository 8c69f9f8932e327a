rtl/blx_pkg.sv
-f dv/tb/tb.f
dv/top/tb_env_selftest.sv
