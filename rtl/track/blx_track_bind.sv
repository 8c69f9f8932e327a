// Checker bind for tracking
`ifndef SYNTHESIS
bind blx_tracking blx_tracking_checker u_checker (.*);
`endif
