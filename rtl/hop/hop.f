blx_hopset_pkg.sv
blx_hop_pkg.sv
blx_hop_set_select.sv
blx_hop_set_ctrl.sv
blx_hop_link.sv
blx_hop_seq.sv
blx_hop_link_checker.sv
blx_hop_seq_checker.sv
blx_hop_set_select_checker.sv
blx_hop_set_ctrl_checker.sv
blx_hop_bind.sv
