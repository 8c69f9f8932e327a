rtl/blx_pkg.sv
rtl/eq/blx_eq_tables_pkg.sv
rtl/eq/blx_eq_pkg.sv
rtl/eq/blx_eq_decision.sv
dv/unit/equalizer/eq_model_pkg.sv
dv/unit/eq_decision/dec_model_pkg.sv
dv/unit/eq_decision/tb_eq_decision.sv
