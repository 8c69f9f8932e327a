rtl/blx_pkg.sv
rtl/eq/blx_eq_tables_pkg.sv
rtl/eq/blx_eq_pkg.sv
rtl/eq/blx_nr_recip.sv
dv/unit/nr_recip/tb_nr_recip.sv
