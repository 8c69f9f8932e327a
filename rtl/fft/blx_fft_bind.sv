// Checker binds for the FFT unit
`ifndef SYNTHESIS
bind blx_fft blx_fft_checker u_checker (.*);

bind blx_fft_feed blx_fft_feed_checker #(
    .GRANT_LATENCY_MAX(GRANT_LATENCY_MAX),
    .SELECT_COPIES(SELECT_COPIES)
) u_checker (.*);

bind blx_fft_bfp blx_fft_bfp_checker #(.JOB_DEPTH(JOB_DEPTH)) u_checker (.*);
`endif
