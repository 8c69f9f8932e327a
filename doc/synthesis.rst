Synthesis and timing
====================

We synthesize the receiver at the slow corner of ASAP7 (RVT cells, SS, 0.63 V, 100 C) against
one clock of 2,604 ps (384 MHz) with 50 ps of uncertainty, and every data port carries a maximum
delay of 40 percent of the period and a minimum delay of 20 ps. The RAM wrappers are built with ``BLX_USE_MACROS``, and an array goes to a macro
when it holds more than 4,096 bits, or when its depth is exactly that of a register-file macro and
the macro is smaller than the array in flops (specification, shared blocks, RAM wrappers). That
gives 43 macros in both builds:

.. list-table::
   :header-rows: 1

   * - Array
     - Size
     - Macros
     - Why
   * - sample tiles
     - 32 of 128 x 24 bits
     - 32 ``fakeregfile_128x64``, 24 of 64 bits used
     - depth of the macro, 275 um2 against about 1,660 um2 in flops
   * - equalizer state RAM
     - 32 words, over 4,096 bits
     - eight ``fakeregfile_32x46``
     - over 4,096 bits
   * - output FIFO
     - 64 words, over 4,096 bits
     - two ``fakeregfile_64x64``
     - over 4,096 bits
   * - FFT output buffer
     - 64 x 36 bits
     - one ``fakeregfile_64x64``
     - depth of the macro, 229 um2 against about 1,240 um2 in flops

Every other array stays in flops. The macros take 10,153 um2 of the area of each build, of which
the sample tiles take 8,806 um2. The sample buffer keeps its two-cycle read: the macro's read data
(218 ps after the clock) goes through the 32-to-1 tile select of each client into the client's
output register within the cycle, so no latency was added. Neither the tile select nor the FFT
buffer's rounding after its macro appears among the failing paths.

The commands, the file layout and the flow settings are described in ``syn/README.rst``. Every
figure below names the make target that measured it. The RTL was still moving while they were
taken, so a new run will differ in detail.

Reading the slack
-----------------

Each synthesis run gives two setup slacks, and they answer different questions.

- The netlist slack times the synthesized netlist with ideal clocks and wire loads estimated from
  fan-out, before any buffering or sizing. It shows the logic depth of a path, and a negative
  value marks a stage that carries more than one wide operation.
- The estimate slack adds the repair that layout will do (buffers, sizing, port buffers and the
  clock tree). It is the better forecast of the routed result.

Every unit met setup on its register-to-register paths after routing, even the tracking unit at
-320 ps in the netlist (+110 ps register to register and +32 ps on all paths at the slow corner,
see Layout below). We still list every
stage that fails in the netlist, because each one is a multiply that shares its stage with a
multiplexer, a table lookup or a second operation, and it uses up margin that layout needs
elsewhere.

Whole design
------------

Measured by ``make synth``.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Registers
     - Area (um2)
     - Netlist slack (ps)
     - Estimate slack (ps)
     - Failing endpoints
   * - single
     - 413,912
     - 80,011
     - 73,547
     - -230
     - +15
     - 137
   * - diversity
     - 415,023
     - 80,094
     - 73,361
     - -230
     - +1
     - 139

These figures are of the design after the rework of the FFT, scheduler, demapper, equalizer and
tracking stages, with the sample tiles on macros. The worst netlist paths are in the equalizer (the
MMSE output multiply in the single build, the bin path's signal products in the diversity build),
and the estimate of both builds is set by the equalizer's common-phase turn
(``u_prep.turn_re_sin_e2``). No failing path starts at a sample tile or at the FFT buffer.

Moving the sample tiles to macros takes about 360,000 cells and 44,400 um2 out of each build.
Before the rework, ``make synth`` gave 372,699 cells and 67,768 um2 for the single build with the
tiles on macros, and 733,023 cells and 112,229 um2 with the tiles in flops. That run with the
tiles on macros also showed -1,237 ps on the hop sequencer's tick difference, whose source drove
35 loads through one small inverter in that netlist. The path did not fail with the tiles in
flops, and it does not fail now.

Units
-----

Measured by ``make synth-units``. Each unit is synthesized on its own with ``syn/blx_unit.sdc``,
which gives every port of the unit the top's 40 percent budget. A path that enters or leaves a
unit is therefore timed more harshly than it is in the whole design, where most unit outputs come
straight from a register. Units without ``NUM_ANTENNAS`` have one row.

.. list-table::
   :header-rows: 1

   * - Unit (build)
     - Cells
     - Registers
     - Area (um2)
     - Netlist slack (ps)
     - Estimate slack (ps)
     - Failing endpoints
   * - ``blx_ingest``
     - 4,022
     - 1,117
     - 678
     - +222
     - +204
     - 0
   * - ``blx_sample_buf``
     - 6,461
     - 332
     - 9,681
     - +990
     - +1,061
     - 0
   * - ``blx_hop_seq`` (single)
     - 58,850
     - 11,708
     - 8,838
     - -71
     - +7
     - 12
   * - ``blx_hop_seq`` (diversity)
     - 41,612
     - 7,161
     - 5,874
     - -114
     - +9
     - 37
   * - ``blx_scheduler`` (single)
     - 57,425
     - 12,090
     - 9,280
     - -152
     - +50
     - 30
   * - ``blx_scheduler`` (diversity)
     - 33,768
     - 7,062
     - 5,602
     - -93
     - +37
     - 5
   * - ``blx_acq_pool`` (single)
     - 97,631
     - 18,920
     - 14,659
     - -213
     - -87
     - 110
   * - ``blx_acq_pool`` (diversity)
     - 161,701
     - 31,413
     - 24,430
     - -256
     - +16
     - 184
   * - ``blx_tracking``
     - 54,185
     - 13,202
     - 8,784
     - -320
     - 0
     - 160
   * - ``blx_fft`` (single)
     - 21,794
     - 5,096
     - 3,172
     - +58
     - +146
     - 0
   * - ``blx_fft`` (diversity)
     - 22,168
     - 5,206
     - 3,226
     - +40
     - +129
     - 0
   * - ``blx_equalizer`` (single)
     - 56,207
     - 9,235
     - 8,641
     - -102
     - +12
     - 24
   * - ``blx_equalizer`` (diversity)
     - 66,057
     - 12,037
     - 10,169
     - -101
     - +8
     - 43
   * - ``blx_demapper``
     - 8,792
     - 1,403
     - 1,717
     - -21
     - +51
     - 1
   * - ``blx_regfile`` (single)
     - 44,895
     - 10,043
     - 7,142
     - -188
     - +6
     - 177
   * - ``blx_regfile`` (diversity)
     - 24,112
     - 5,162
     - 3,762
     - -117
     - +2
     - 40

``blx_tracking`` builds the same netlist for both values of ``NUM_ANTENNAS``, so it has one row.

The rows of the scheduler, the FFT and the demapper come from a later run than the others, after
those units were reworked as described under the next heading. Every failing endpoint of the
scheduler starts at a port: ``init_busy``, ``ingest_count`` and
``hop_sched_event``, which in the whole design come from registers of the neighbouring units. With
the port delays set to zero (``make synth-units`` with ``SYN_UNIT_SDC`` naming a copy of
``syn/blx_unit.sdc`` whose ``io_max`` is 0), both scheduler builds meet, by +7 ps (single) and
+73 ps (diversity). The one failing endpoint of the demapper is internal. The weight rho + 1 is
registered and feeds the first multiplies of both axes, and the unbuffered fan-out of its bits
leaves the high product of one axis 21 ps short. The estimate, which buffers such nets, meets.

Paths that fail in the netlist
------------------------------

Measured by ``make synth``. Each row groups the bits of one register pair, with the worst
netlist slack in each build (a dash where the pair meets). The full lists are in the section
``failing endpoints`` of ``build/syn/top-single/synth.rpt`` and ``build/syn/top-diversity/synth.rpt``.

.. list-table::
   :header-rows: 1

   * - Start
     - End
     - Single (ps)
     - Diversity (ps)
     - RTL
   * - ``u_equalizer.u_chan_est.u_cpe.walk``
     - ``u_equalizer.u_chan_est.u_cpe.corr_*_m1``, ``pow_*_m1``
     - -280
     - -325
     - ``rtl/eq/blx_eq_cpe.sv:80``, the one-hot walk is encoded, picks a pilot and feeds the multiplies in one stage
   * - ``u_acq_pool.pool_result``
     - ``u_tracking.residual_product_s1``
     - -169
     - -236
     - ``rtl/track/blx_tracking.sv:240``, lookup in ``FREQ_RECIP`` and multiply in one stage
   * - ``u_equalizer.u_chan_est.u_prep.valid_pipe``
     - ``u_equalizer.u_chan_est.u_prep.rot_*_sin_p2``
     - -197
     - -213
     - ``rtl/eq/blx_eq_prep.sv:156``, operand select and multiply in one stage
   * - ``u_acq_pool...u_engine.search_q``
     - ``u_acq_pool...u_engine.thr_product_f1``
     - -173
     - -187
     - ``rtl/acq/blx_acq_engine.sv:500``
   * - ``u_equalizer.u_chan_est.u_bin_path.g_*_g2``
     - ``u_equalizer.u_chan_est.u_bin_path.csi_*_p1``
     - -179
     - -120
     - ``rtl/eq/blx_eq_bin_path.sv:264``
   * - ``u_fft.u_core.u_twiddle*.*_s1``
     - ``u_fft.u_core.u_twiddle*.*_s2``
     - -164
     - -74
     - ``rtl/fft/blx_fft_twiddle.sv:88``
   * - ``u_tracking.scale_s1``
     - ``u_tracking.scale_product_s2``
     - -117
     - -157
     - ``rtl/track/blx_tracking.sv:178``
   * - ``u_acq_pool...u_engine.search_q``
     - ``u_acq_pool...u_engine.scale_product_q``
     - -114
     - -153
     - ``rtl/acq/blx_acq_engine.sv:161``, lookup in ``FREQ_SCALE`` and multiply in one stage
   * - ``u_acq_pool...u_corr.out_c*``
     - ``u_acq_pool...u_engine.cross_p1``
     - -148
     - -139
     - ``rtl/acq/blx_acq_engine.sv:369``
   * - ``u_equalizer.u_chan_est.u_bin_path.stage_bin``
     - ``u_equalizer.u_chan_est.u_bin_path.sig_*_p1``
     - -123
     - -147
     - ``rtl/eq/blx_eq_bin_path.sv:266``
   * - ``u_equalizer.u_chan_est.u_prep.weight_shift_p2``
     - ``u_equalizer.u_chan_est.u_prep.noise_p3``
     - -123
     - -62
     - ``rtl/eq/blx_eq_prep.sv:181``
   * - ``u_equalizer.u_chan_est.u_bin_path.side``
     - ``u_equalizer.u_chan_est.u_bin_path.weight_*_g1``
     - -51
     - -121
     - ``rtl/eq/blx_eq_bin_path.sv:224``
   * - ``u_equalizer.u_chan_est.u_prep.u_state_ram`` (macro read data)
     - ``u_equalizer.u_chan_est.u_prep.noise_diff_p2``
     - -15
     - -118
     - ``rtl/eq/blx_eq_prep.sv:128``, a subtract on the macro's read data, which arrives late in the cycle
   * - ``u_equalizer.u_chan_est.u_cpe.walk``
     - ``u_equalizer.u_chan_est.u_cpe.corr_im_acc``
     - -23
     - -118
     - ``rtl/eq/blx_eq_cpe.sv:138``
   * - ``u_scheduler.run_count``
     - ``u_scheduler.u_data_age.first_older``
     - -106
     - -
     - ``rtl/sched/blx_sched_age_matrix.sv:66``

Smaller misses, down to -96 ps, are in the CORDIC gain multiply (``rtl/common/blx_cordic_vec.sv:106``),
the threshold scaling of the acquisition engines, the MMSE output multiply, the CPE totals, the
hop sequencer's tick difference and pending-symbol order, and the CSI weight multiply of the
demapper, which takes the equalizer's output before any register (``rtl/out/blx_demap_llr.sv:76``).

The table and the paragraph above come from the run before the FFT, the scheduler and the
demapper were reworked. The twiddle now looks its coefficient up a cycle ahead and splits each
product at bit 8 of the coefficient, the derotator splits its gain multiply likewise, the
scheduler's age order writes a new place a cycle after the link enters and every waiting search
has its intact bit beside it, and the demapper registers its input and splits its weight multiply
at bit 9.

The whole-design figures at the top of this page come from ``make synth`` on the reworked design,
and the path table was not rebuilt from that run. There, the worst path is the equalizer's CPE
walk (-374 ps, single build). The scheduler has no failing endpoint in either build. The FFT's
W8 twiddle misses in the single build, on the product with the coefficient's high byte
(-164 ps, 5 endpoints), and the demapper's metric stage misses in both builds (-98 ps single,
-109 ps diversity). The synthesis tool reported for both builds that it traded spare time for
area against its layout estimate, which is positive, so a stage that meets in one run can miss in
another. In the unit runs above, the W8 twiddle meets and the demapper's metric stage meets by
+18 ps.

Layout
------

Measured by ``make pnr`` with ``PNR_RUNS`` set to the fifteen unit runs below, each from the
netlist of ``make synth-units`` above and ``syn/blx_unit.sdc``. Every run finished the flow to GDS
with every signal net routed and no DRC violation left by the router. Slacks are in ps after
extraction, and the last column is the worst register-to-register hold slack at the fast corner.

.. list-table::
   :header-rows: 1

   * - Unit (build)
     - Result
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - BC hold, internal
   * - ``blx_ingest``
     - pass
     - 411.8
     - 40.4
     - 442.1
     - 8.4
     - 8.4
   * - ``blx_hop_seq`` (single)
     - fail
     - -17.4
     - -39.9
     - 796.9
     - -59.4
     - -3.0
   * - ``blx_hop_seq`` (diversity)
     - fail
     - -16.1
     - 70.2
     - 800.2
     - 6.1
     - 6.1
   * - ``blx_scheduler`` (single)
     - fail
     - 73.4
     - -209.5
     - 806.0
     - -136.3
     - -22.0
   * - ``blx_scheduler`` (diversity)
     - fail
     - 78.9
     - -195.0
     - 841.8
     - -134.0
     - -14.4
   * - ``blx_acq_pool`` (single)
     - pass
     - 248.5
     - 67.4
     - 425.8
     - 5.8
     - 5.8
   * - ``blx_acq_pool`` (diversity)
     - pass
     - 321.4
     - 67.0
     - 423.9
     - 6.7
     - 6.7
   * - ``blx_tracking``
     - pass
     - 32.2
     - 73.1
     - 826.5
     - 7.4
     - 7.4
   * - ``blx_fft`` (single)
     - pass
     - 37.5
     - 64.5
     - 273.5
     - 3.8
     - 3.8
   * - ``blx_fft`` (diversity)
     - pass
     - 86.5
     - 71.1
     - 302.2
     - 6.4
     - 6.4
   * - ``blx_equalizer`` (single)
     - pass
     - 280.5
     - 32.1
     - 976.3
     - 5.2
     - 5.2
   * - ``blx_equalizer`` (diversity)
     - fail
     - 228.1
     - 37.8
     - 948.5
     - -2.4
     - -2.4
   * - ``blx_demapper``
     - pass
     - 84.3
     - 68.6
     - 421.5
     - 8.4
     - 8.4
   * - ``blx_regfile`` (single)
     - pass
     - 200.5
     - 72.1
     - 413.5
     - 7.2
     - 7.2
   * - ``blx_regfile`` (diversity)
     - pass
     - 129.7
     - 67.2
     - 420.3
     - 8.6
     - 8.6

The setup failures of the hop sequencer are on paths from its ports (``ingest_hop_tick`` and
``regs_hop_cmd`` into ``tick_diff_s1``), whose sources register them, so they come from the 40
percent input budget and not from the logic. Its register-to-register setup slack is +289 ps or
more in both builds.

Most hold failures are on ports too. The unit SDC gives inputs a minimum delay of 20 ps from the
ideal clock edge, while the clock tree puts the capturing registers about 260 ps later at the slow
corner. In the whole design the launching register of the neighbouring unit sits behind the same
tree, so these failures do not carry over. The scheduler has thousands of such inputs
(``hop_info_cur`` and ``hop_info_prev``), which likely leaves hold repair short for its internal
paths. The register-to-register misses of 2 to 22 ps at the fast corner
respond to a larger hold margin: ``HOLD_SLACK_MARGIN=30 make pnr PNR_RUNS=unit-eq-diversity``
passed with +177.2 ps setup at WC and +19.6 ps hold at BC. The same margin left the hop sequencer
(single) failing on its ports (-61.7 ps hold at WC, -78.8 ps at BC).

The sample buffer (363,006 cells) and the whole design (about 730,000 cells) have not been laid
out.
