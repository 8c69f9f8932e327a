// Checker binds for the shared blocks
`ifndef SYNTHESIS
bind blx_ram_1r1w blx_ram_1r1w_checker #(.DEPTH(DEPTH)) u_checker (.*);

bind blx_ram_1rw blx_ram_1rw_checker #(.DEPTH(DEPTH)) u_checker (.*);

bind blx_sync_fifo blx_sync_fifo_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_checker (.*);

bind blx_rr_arbiter blx_rr_arbiter_checker #(.N(N)) u_checker (.*);

bind blx_reset_sync blx_reset_sync_checker u_checker (.*);

bind blx_init_seq blx_init_seq_checker u_checker (.*);

bind blx_cordic_vec blx_cordic_vec_checker #(
    .IN_W         (IN_W),
    .ANGLE_W      (ANGLE_W),
    .STAGES       (STAGES),
    .LATENCY      (LATENCY),
    .XY_W         (XY_W),
    .ROTATE_COPIES(ROTATE_COPIES)
) u_checker (.*);
`endif
