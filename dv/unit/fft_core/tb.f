rtl/blx_pkg.sv
+incdir+rtl/fft
rtl/fft/blx_fft_bf_stage.sv
rtl/fft/blx_fft_twiddle.sv
rtl/fft/blx_fft_core.sv
dv/unit/fft_core/tb_fft_core.sv
