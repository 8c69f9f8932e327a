rtl/blx_pkg.sv
-F rtl/common/common.f
-F rtl/hop/hopset.f
+incdir+dv/model/ref
dv/model/ref/blx_ref_pkg.sv
dv/unit/hop_set_select/tb_hop_set_pkg.sv
dv/unit/hop_set_select/tb_hop_set_select.sv
