blx_hopset_pkg.sv
