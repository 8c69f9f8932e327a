# Scheduler at two links and one engine: per-link order, no duplication, bounded waits, tile
# ownership. A bounded proof whose depth holds the wait bounds, and a cover that reaches them.
[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 18
cover: mode cover
cover: depth 18

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang blx_pkg.sv blx_sched_age_matrix.sv blx_scheduler.sv blx_sched_formal.sv --top blx_sched_formal
prep -top blx_sched_formal
async2sync

[files]
../../rtl/blx_pkg.sv
../../rtl/sched/blx_sched_age_matrix.sv
../../rtl/sched/blx_scheduler.sv
blx_sched_formal.sv
