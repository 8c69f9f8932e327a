rtl/blx_pkg.sv
+incdir+dv/model/ref
dv/model/ref/blx_ref_pkg.sv
dv/unit/ref_model/blx_ref_tx_pkg.sv
dv/unit/ref_model/tb_ref_model.sv
