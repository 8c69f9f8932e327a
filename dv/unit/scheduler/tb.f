rtl/blx_pkg.sv
rtl/sched/blx_sched_age_matrix.sv
rtl/sched/blx_scheduler.sv
rtl/sched/blx_scheduler_checker.sv
rtl/sched/blx_scheduler_bind.sv
dv/unit/scheduler/tb_scheduler.sv
