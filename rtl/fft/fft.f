+incdir+.
blx_gain_derotate.sv
blx_fft_bf_stage.sv
blx_fft_twiddle.sv
blx_fft_core.sv
blx_fft_feed.sv
blx_fft_bfp.sv
blx_fft.sv
blx_fft_feed_checker.sv
blx_fft_bfp_checker.sv
blx_fft_checker.sv
blx_fft_bind.sv
