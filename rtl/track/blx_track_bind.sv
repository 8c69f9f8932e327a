// Checker binds for tracking
`ifndef SYNTHESIS
bind blx_tracking blx_tracking_checker #(
    .COMMIT_DEPTH  (COMMIT_DEPTH),
    .COMMIT_COUNT_W(COMMIT_COUNT_W),
    .ANGLE_W       (ANGLE_W),
    .TAKE_COPIES   (TAKE_COPIES)
) u_checker (.*);

bind blx_trk_cp_corr blx_trk_cp_corr_checker #(
    .NUM_WINDOWS(NUM_WINDOWS),
    .SUM_KINDS  (SUM_KINDS)
) u_cp_corr_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .pair_valid_s2  (pair_valid_s2),
    .restart        (restart),
    .window_add_s2  (window_add_s2),
    .window_clear_s2(window_clear_s2)
);
`endif
