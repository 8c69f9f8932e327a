+incdir+dv/tb
+incdir+dv/model/ref
dv/model/ref/blx_ref_pkg.sv
dv/model/blx_model_pkg.sv
dv/tb/blx_ctrl_if.sv
dv/tb/blx_sample_if.sv
dv/tb/blx_llr_if.sv
dv/tb/blx_retune_if.sv
dv/tb/blx_axil_if.sv
dv/tb/blx_eq_tap_pkg.sv
dv/tb/blx_eq_tap_if.sv
dv/tb/blx_tb_pkg.sv
