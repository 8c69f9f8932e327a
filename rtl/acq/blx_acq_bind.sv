// Checker bind for the acquisition pool
`ifndef SYNTHESIS
bind blx_acq_pool blx_acq_checker u_checker (.*);
`endif
