blx_sched_age_matrix.sv
blx_scheduler.sv
blx_scheduler_checker.sv
blx_scheduler_bind.sv
