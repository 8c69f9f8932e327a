rtl/blx_pkg.sv
-F rtl/common/common.f
-F rtl/fft/fft.f
dv/unit/fft/tb_fft_model_pkg.sv
dv/unit/fft/tb_fft_env.sv
dv/unit/fft/tb_fft.sv
