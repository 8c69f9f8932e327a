rtl/blx_pkg.sv
-F rtl/common/common.f
rtl/hop/blx_hopset_pkg.sv
-F rtl/regs/regs.f
dv/unit/link_stats/link_stats_model_pkg.sv
dv/unit/regfile/tb_regfile_pkg.sv
dv/unit/regfile/tb_regfile_bench.sv
dv/unit/regfile/tb_regfile.sv
