+incdir+.
blx_ram_1r1w.sv
blx_ram_1rw.sv
blx_sync_fifo.sv
blx_rr_arbiter.sv
blx_reset_sync.sv
blx_init_seq.sv
blx_rx_ctrl.sv
blx_cordic_vec.sv
blx_ram_1r1w_checker.sv
blx_ram_1rw_checker.sv
blx_sync_fifo_checker.sv
blx_rr_arbiter_checker.sv
blx_reset_sync_checker.sv
blx_init_seq_checker.sv
blx_cordic_vec_checker.sv
blx_axis_checker.sv
blx_axil_checker.sv
blx_common_bind.sv
