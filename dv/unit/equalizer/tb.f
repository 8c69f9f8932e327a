rtl/blx_pkg.sv
rtl/common/blx_ram_1r1w.sv
+incdir+rtl/common
rtl/common/blx_cordic_vec.sv
-F rtl/eq/eq.f
dv/unit/equalizer/eq_model_pkg.sv
dv/unit/eq_decision/dec_model_pkg.sv
dv/unit/equalizer/eq_if.sv
dv/unit/equalizer/eq_env_pkg.sv
dv/unit/equalizer/tb_equalizer.sv
