# M072: 16-QAM sign metric of the real axis selected by bit INNER_W-2 of the level metric
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -I . blx_pkg.sv netlists.v miter.sv --top blx_mutant_miter
prep -flatten -top blx_mutant_miter
opt_clean
opt_merge -share_all
opt_clean

[files]
blx_pkg.sv
netlists.v
miter.sv
rule.svh
