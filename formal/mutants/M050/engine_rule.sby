# The rule of M050 proved on the sync search engine, every input free after the first reset
[tasks]
single
diversity

[options]
mode prove

[engines]
abc pdr

[script]
single: read_slang -D SYNTHESIS -I . blx_pkg.sv blx_ram_1r1w.sv blx_cordic_vec.sv blx_hopset_pkg.sv blx_track_table_pkg.sv blx_gain_derotate.sv blx_sync_table_pkg.sv blx_acq_corr.sv blx_acq_metric.sv blx_acq_peak.sv blx_acq_engine.sv blx_metric_clear_check.sv --top blx_acq_engine
diversity: read_slang -D SYNTHESIS -I . -G NUM_ANTENNAS=2 blx_pkg.sv blx_ram_1r1w.sv blx_cordic_vec.sv blx_hopset_pkg.sv blx_track_table_pkg.sv blx_gain_derotate.sv blx_sync_table_pkg.sv blx_acq_corr.sv blx_acq_metric.sv blx_acq_peak.sv blx_acq_engine.sv blx_metric_clear_check.sv --top blx_acq_engine
prep -top blx_acq_engine
async2sync

[files]
../../../rtl/blx_pkg.sv
../../../rtl/common/blx_ram_1r1w.sv
../../../rtl/common/blx_cordic_vec.sv
../../../rtl/common/blx_cordic_table.svh
../../../rtl/hop/blx_hopset_pkg.sv
../../../rtl/track/blx_track_table_pkg.sv
../../../rtl/fft/blx_gain_derotate.sv
../../../rtl/fft/blx_sine_table.svh
../../../rtl/acq/blx_sync_table_pkg.sv
../../../rtl/acq/blx_acq_corr.sv
../../../rtl/acq/blx_acq_metric.sv
../../../rtl/acq/blx_acq_peak.sv
../../../rtl/acq/blx_acq_engine.sv
blx_metric_clear_check.sv
