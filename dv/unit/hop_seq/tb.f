rtl/blx_pkg.sv
-F rtl/common/common.f
-F rtl/hop/hop.f
dv/unit/hop_seq/tb_hop_seq.sv
