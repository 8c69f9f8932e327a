blx_regs_pkg.sv
blx_axil_slave.sv
blx_regs_read_or.sv
blx_link_stats.sv
blx_regs_hopset_quality.sv
blx_regs_hopset_set.sv
blx_regfile.sv
blx_regfile_checker.sv
blx_link_stats_checker.sv
blx_regfile_bind.sv
blx_link_stats_bind.sv
