`verilator_config

// The package carries the parameters of every unit, and any one file list uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/blx_pkg.sv"

// The hop-set package also carries the quality table's formats, which the builds do not use yet
lint_off -rule UNUSEDPARAM -file "*rtl/hop/blx_hopset_pkg.sv"

// The active configuration is read back by software only: every unit takes the copy in its hop
// record, so the top leaves the register file's active-set output open
lint_off -rule PINCONNECTEMPTY -file "*rtl/blx_ofdm_rx.sv" -match "*regs_cfg_active*"

// The MMSE forms its signal shift from the divisor's leading zeros, so it leaves the reciprocal's
// lead output open
lint_off -rule PINCONNECTEMPTY -file "*rtl/eq/blx_mmse.sv" -match "*out_lead*"
