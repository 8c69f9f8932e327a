# Scheduler at four links: per-link order, no duplication, bounded waits, tile ownership.
# A bounded proof of 22 cycles, run from this folder.
[tasks]
prove

[options]
mode bmc
depth 22

[engines]
abc bmc3

[script]
read_slang blx_pkg.sv blx_sched_age_matrix.sv blx_scheduler.sv blx_sched_formal.sv --top blx_sched_formal
prep -top blx_sched_formal
async2sync

[files]
../../rtl/blx_pkg.sv
../../rtl/sched/blx_sched_age_matrix.sv
../../rtl/sched/blx_scheduler.sv
blx_sched_formal.sv
