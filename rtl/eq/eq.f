blx_eq_tables_pkg.sv
blx_eq_pkg.sv
blx_nr_recip.sv
blx_eq_capture.sv
blx_eq_burst.sv
blx_eq_turn.sv
blx_eq_noise.sv
blx_eq_smooth.sv
blx_eq_prep.sv
blx_eq_cpe.sv
blx_eq_phasor.sv
blx_eq_step.sv
blx_eq_bin_path.sv
blx_eq_track_read.sv
blx_eq_track_implied.sv
blx_eq_track_angle.sv
blx_eq_track_write.sv
blx_eq_track_update.sv
blx_eq_track.sv
blx_chan_est.sv
blx_combiner.sv
blx_eq_decision.sv
blx_mmse.sv
blx_equalizer.sv
blx_eq_checker.sv
blx_eq_bind.sv
