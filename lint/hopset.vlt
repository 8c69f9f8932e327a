`verilator_config

// The hop-set package carries the formats of both sub-units, and each uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/hop/blx_hopset_pkg.sv"
