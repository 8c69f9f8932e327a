rtl/blx_pkg.sv
-F rtl/common/common.f
+incdir+rtl/fft
rtl/fft/blx_gain_derotate.sv
rtl/hop/blx_hopset_pkg.sv
-F rtl/acq/acq.f
+incdir+dv/model/ref
dv/model/ref/blx_ref_pkg.sv
dv/unit/acq_pool/acq_tx_pkg.sv
dv/unit/acq_pool/acq_tile_model.sv
dv/unit/acq_pool/tb_acq_pool.sv
