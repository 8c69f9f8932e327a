rtl/blx_pkg.sv
-F rtl/common/common.f
rtl/track/blx_track_table_pkg.sv
-F rtl/track/track.f
dv/unit/tracking/trk_model_pkg.sv
dv/unit/tracking/tb_tracking.sv
