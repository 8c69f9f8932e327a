rtl/blx_pkg.sv
+incdir+rtl/fft
rtl/fft/blx_gain_derotate.sv
dv/unit/gain_derotate/tb_gain_derotate.sv
