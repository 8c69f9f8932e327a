-GNUM_ANTENNAS=1
rtl/blx_pkg.sv
-F rtl/common/common.f
-F rtl/ingest/ingest.f
-F rtl/hop/hop.f
-F rtl/sched/sched.f
-F rtl/acq/acq.f
-F rtl/track/track.f
-F rtl/fft/fft.f
-F rtl/eq/eq.f
-F rtl/out/out.f
-F rtl/regs/regs.f
rtl/blx_ofdm_rx.sv
