rtl/blx_pkg.sv
-F rtl/common/common.f
-F rtl/hop/hop.f
+incdir+dv/model/ref
dv/model/ref/blx_ref_pkg.sv
dv/unit/hop_set_ctrl/tb_hop_set_ctrl.sv
