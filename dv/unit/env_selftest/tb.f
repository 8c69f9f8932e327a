rtl/blx_pkg.sv
-f dv/tb/tb.f
dv/unit/env_selftest/tb_env_selftest.sv
