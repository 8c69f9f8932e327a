blx_trk_carry_save.sv
blx_trk_window_sum.sv
blx_trk_cp_corr.sv
blx_trk_cpe.sv
blx_tracking.sv
blx_tracking_checker.sv
blx_trk_cp_corr_checker.sv
blx_track_bind.sv
