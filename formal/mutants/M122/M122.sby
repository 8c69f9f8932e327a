# M122: the low mask of the x step for shifts up to XY_W, against the original CORDIC
[options]
mode prove
depth 2

[engines]
smtbmc yices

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
