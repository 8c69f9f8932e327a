`verilator_config

// The package carries the parameters of every unit, and any one file list uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/blx_pkg.sv"
