// Checker bind for tracking
`ifndef SYNTHESIS
bind blx_tracking blx_tracking_checker #(
    .COMMIT_DEPTH  (COMMIT_DEPTH),
    .COMMIT_COUNT_W(COMMIT_COUNT_W),
    .ANGLE_W       (ANGLE_W)
) u_checker (.*);
`endif
