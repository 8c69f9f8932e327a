-f rtl/build_single.f
-F rtl/common/models/models.f
-f dv/tb/tb.f
dv/tb/blx_eq_tap_bind.sv
+incdir+dv/top
dv/top/blx_probe_pkg.sv
dv/top/blx_top_tests_pkg.sv
dv/top/tb_top.sv
dv/top/blx_sched_probe.sv
dv/top/blx_admission_monitor.sv
dv/top/blx_hop_probe.sv
dv/top/blx_regfile_probe.sv
dv/top/blx_core_probe.sv
dv/top/blx_demap_probe.sv
dv/top/blx_quality_probe.sv
dv/top/blx_reset_port_checker.sv
dv/top/blx_reset_port_bind.sv
dv/top/blx_top_probe_binds.sv
