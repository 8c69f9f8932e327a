`verilator_config

// Bound checkers sample rst_n in disable iff, which Verilator counts as a synchronous use of an
// asynchronous reset. This file is only given to the pass that includes the checkers, and the design
// alone is linted without it.
lint_off -rule SYNCASYNCNET
