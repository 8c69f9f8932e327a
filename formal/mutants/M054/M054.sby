# M054: carried length of the noise estimate loaded a cycle later, against the original prep stage
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . blx_pkg.sv blx_eq_tables_pkg.sv blx_eq_pkg.sv netlists.v miter.sv --top blx_mutant_miter
prep -flatten -top blx_mutant_miter
opt_clean
opt_merge -share_all
opt_clean

[files]
blx_pkg.sv
blx_eq_tables_pkg.sv
blx_eq_pkg.sv
netlists.v
miter.sv
rule.svh
