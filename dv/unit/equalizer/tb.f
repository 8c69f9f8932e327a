rtl/blx_pkg.sv
rtl/common/blx_ram_1r1w.sv
+incdir+rtl/common
rtl/common/blx_cordic_vec.sv
rtl/eq/blx_eq_tables_pkg.sv
rtl/eq/blx_eq_pkg.sv
rtl/eq/blx_nr_recip.sv
rtl/eq/blx_eq_capture.sv
rtl/eq/blx_eq_prep.sv
rtl/eq/blx_eq_cpe.sv
rtl/eq/blx_eq_step.sv
rtl/eq/blx_eq_bin_path.sv
rtl/eq/blx_chan_est.sv
rtl/eq/blx_combiner.sv
rtl/eq/blx_mmse.sv
rtl/eq/blx_equalizer.sv
rtl/eq/blx_eq_checker.sv
rtl/eq/blx_eq_bind.sv
dv/unit/equalizer/eq_model_pkg.sv
dv/unit/equalizer/eq_if.sv
dv/unit/equalizer/eq_env_pkg.sv
dv/unit/equalizer/tb_equalizer.sv
