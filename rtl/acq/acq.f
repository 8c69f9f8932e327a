../track/blx_track_table_pkg.sv
blx_sync_table_pkg.sv
blx_acq_corr.sv
blx_acq_metric.sv
blx_acq_peak.sv
blx_acq_engine.sv
blx_acq_pool.sv
blx_acq_checker.sv
blx_acq_metric_checker.sv
blx_acq_peak_checker.sv
blx_acq_corr_checker.sv
blx_acq_bind.sv
