// Checker binds for the acquisition pool
`ifndef SYNTHESIS
bind blx_acq_pool blx_acq_checker u_checker (.*);

bind blx_acq_metric blx_acq_metric_checker #(
    .NUM_ANTENNAS(NUM_ANTENNAS),
    .PASS_W(PASS_W),
    .INDEX_W(INDEX_W),
    .WINDOW_W(WINDOW_W),
    .STRONG_COPIES(STRONG_COPIES)
) u_checker (.*);

bind blx_acq_peak blx_acq_peak_checker #(
    .ENERGY_W(ENERGY_W),
    .THRESHOLD_W(THRESHOLD_W),
    .LIMIT_W(LIMIT_W)
) u_checker (.*);

bind blx_acq_corr blx_acq_corr_checker #(
    .ACC_W (ACC_W),
    .COPIES(COPIES)
) u_checker (.*);
`endif
