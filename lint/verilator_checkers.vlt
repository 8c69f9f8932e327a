`verilator_config

// Bound checkers sample rst_n in disable iff, which Verilator counts as a synchronous use of an
// asynchronous reset. This file is only given to the pass that includes the checkers, and the design
// alone is linted without it.
lint_off -rule SYNCASYNCNET

// A checker takes the ports of the unit it is bound to and the unit's build parameter, and in one
// build some of them have nothing to check (the job header of a single-antenna symbol, the
// antenna count in a per-link checker)
lint_off -rule UNUSEDSIGNAL -file "*rtl/eq/blx_eq_checker.sv" -match "*fft_exp_job*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/eq/blx_eq_checker.sv" -match "*job_a*"
lint_off -rule UNUSEDPARAM -file "*rtl/hop/blx_hop_link_checker.sv" -match "*NUM_ANTENNAS*"
