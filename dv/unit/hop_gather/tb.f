rtl/blx_pkg.sv
-F rtl/common/common.f
-F rtl/hop/hopset.f
dv/unit/hop_gather/tb_hop_gather.sv
