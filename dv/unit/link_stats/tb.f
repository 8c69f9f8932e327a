rtl/blx_pkg.sv
rtl/regs/blx_regs_pkg.sv
rtl/regs/blx_link_stats.sv
rtl/regs/blx_link_stats_checker.sv
rtl/regs/blx_link_stats_bind.sv
dv/unit/link_stats/link_stats_model_pkg.sv
dv/unit/link_stats/tb_link_stats.sv
