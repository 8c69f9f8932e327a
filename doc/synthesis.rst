Synthesis and timing
====================

We synthesize the receiver at the slow corner of ASAP7 (RVT cells, SS, 0.63 V, 100 C) against
one clock of 2,604 ps (384 MHz) with 50 ps of uncertainty, and every data port carries a maximum
delay of 40 percent of the period and a minimum delay of 20 ps. The RAM wrappers are built with
``BLX_USE_MACROS``, and an array goes to a macro when it holds more than 4,096 bits, or when its depth is exactly that of a register-file macro and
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
buffer's rounding after its macro is among the slowest paths.

The commands, the file layout and the flow settings are described in ``syn/README.rst``. Every
figure below names the make target that measured it. The whole-design figures come from the RTL
that Whole design describes. The unit, layout, equivalence and netlist simulation figures come from
the RTL that each section or table names.

Reading the slack
-----------------

Each synthesis run gives two setup slacks, and they answer different questions.

- The netlist slack times the synthesized netlist with ideal clocks and wire loads estimated from
  fan-out, before any buffering or sizing. It shows the logic depth of a path, and a negative
  value marks a stage that carries more than one wide operation.
- The estimate slack adds the repair that layout will do (buffers, sizing, port buffers and the
  clock tree). It is the better forecast of the routed result.

We hold the netlist slack of the whole design at zero or above, because a stage that misses there
uses up margin that layout needs elsewhere.

Whole design
------------

``make synth`` synthesizes each build whole against ``syn/blx_ofdm_rx.sdc``, and we hold its
netlist slack at zero or above with no failing endpoint. The synthesis tool trades every
picosecond of spare time for area, and any change of the text draws its cells anew. A stage whose
logic only just fits therefore comes out differently from run to run: a wide sum after a select
may be built as a ripple of full adders, or a select bit may drive 50 to 90 loads through one
small inverter. On the RTL before the changes below, the same endpoints moved by 100 to 250 ps
between runs that differed only in a unit elsewhere or in the tool's seed, and a path that met in
one run missed in the next.

We therefore cut every stage with room to spare, and we check the room with three probes beside
the run that the figures come from. Each probe builds the same RTL once more and times it against
the same SDC:

- ``make synth SYN_SEED=1`` and ``SYN_SEED=2`` draw the cells in other orders, as a change of the
  text elsewhere does.
- ``make synth SYN_BUILD_PERIOD=1000000`` builds for area alone, with no timing goal, so every
  sum is as small and slow as the tool makes it.

.. list-table:: Whole design, ``make synth`` and its probes (``SYN_PATHS=3000``)
   :header-rows: 1

   * - Run
     - Build
     - Cells
     - Registers
     - Area (um2)
     - Netlist slack (ps)
     - Estimate slack (ps)
     - Failing endpoints
   * - ``make synth``
     - single
     - 733,301
     - 157,607
     - 127,725
     - +218.7
     - +119
     - 0
   * - ``make synth``
     - diversity
     - 686,356
     - 148,953
     - 119,619
     - +313.7
     - +8
     - 0
   * - ``SYN_SEED=1``
     - single
     - 732,861
     - 157,607
     - 127,715
     - +268.0
     - +8
     - 0
   * - ``SYN_SEED=1``
     - diversity
     - 685,871
     - 148,953
     - 119,644
     - +289.2
     - +88
     - 0
   * - ``SYN_SEED=2``
     - single
     - 733,155
     - 157,607
     - 127,716
     - +240.9
     - +118
     - 0
   * - ``SYN_SEED=2``
     - diversity
     - 685,647
     - 148,953
     - 119,639
     - +304.4
     - +31
     - 0
   * - ``SYN_BUILD_PERIOD=1000000``
     - single
     - 738,350
     - 157,607
     - 127,648
     - +310.5
     - not timed
     - 0
   * - ``SYN_BUILD_PERIOD=1000000``
     - diversity
     - 691,023
     - 148,953
     - 119,609
     - +278.5
     - not timed
     - 0

Both builds meet with no failing endpoint in every run, and every endpoint of every run has at
least +218.7 ps. The closest paths are the decision unit's level product
(``u_equalizer.u_decision.inner_d3`` from ``test_d2``, +218.7 ps in the single build's plain run,
+268.0 and +310.5 ps in two probes), the window move of channel tracking
(``u_track.u_read.aligned_s9`` from the smoothing's pilot exponent, +240.9 ps in one probe), the
demapper's error energy (``u_demapper.u_llr.energy``, +289.2 ps and up) and the combiner's MMSE
term (``u_combiner.comb_mmse_term``, +278.5 ps and up) in the diversity build. The area-only
build has no timing goal, so its estimate slack is left out. Every run was made on commit
853eb80, whose RTL is that of every unit row below.

The stages were cut as follows. Every change is exact in value and in cycle, adds no cycle at a
port, and is checked by the unit benches and top-level tests as they were. Where a register copy
was added, the unit's checker asserts that it equals its original.

.. list-table::
   :header-rows: 1

   * - Unit
     - Stages
   * - scheduler
     - Each link tests its own head against the credits, the FFT offer and the drop register,
       so a pop is the oldest flag and one gate. The pop leaves the run count, and the admitted
       beats the credits, one cycle later, and the window after the head is formed a cycle
       ahead. Data events are decoded per link at the port register. The search grant is two
       registers that load every cycle with one flag choosing between them. The age matrix
       breaks ties by whether the pointer has passed each link.
   * - hop sequencer
     - The position less the hop's offset has its own register, so the data close and the late
       apply bound compare a flop with constants, and the slot length keeps flags for its two
       lengths. The count difference to the slot base is split in three parts, each formed for
       both borrows. The event port and the set select keep their rotation as a mask. The tick
       stage registers one strobe per stream, and each link forms its next positions, later
       stream and skew verdict for both outcomes of the tick from its registers, so the tick
       only picks among finished values.
   * - tracking
     - The NCO advance, the frequency scaling and the residual product are reduced to a sum
       and a carry word in one stage and added in the next. The loop sum reads its own copy of
       the phase error. The CP correlator keeps each product as two parts and each window sum
       in two halves with a registered carry, with the add and clear flags kept in one copy
       per sum. Every link forms its own fine-timing vote, shift and anchor step from its own
       registers, and a one-hot copy of the link number only enables the writes. The grant
       stage registers both CFO candidates and the selected anchor before it picks and
       subtracts.
   * - acquisition pool
     - Stage 7 also adds both lags of each pair, and stage 8 only picks the sum, one lag or
       zero. The window sums are added in halves over stages 8 and 9, the cross products in
       four parts, and the scale and threshold products as sums of parts in a free-running
       limit pipeline.
   * - FFT
     - The W8 twiddle multiplies by its constant in one stage and picks the sum by the turn in
       the next, the W32 products and the derotator's gain and rotation are sums of shifted
       values, and the feed selects its stored job through register copies formed a cycle
       ahead.
   * - equalizer
     - Wide products are formed in parts of about 9 by 9 bits (the bin path's interpolation,
       weight, signal and CSI products, the capture's squares, the turn, the step's agreement,
       the decision's squares and limit, the MMSE's signal product, and tracking's implied,
       angle and window-move products), and each low half's carry joins in the next stage that
       already exists. The pilot turn keeps the step or its complement and forms each turned
       component in four parts. The noise mean and the CPE sums are added in halves over two stages,
       and the CPE accumulators are loaded a cycle before their first pilot. The reciprocal's
       two multiplies are eight small products each, and the phasor starts its products as the
       reciprocal arrives.
   * - demapper
     - The stage-1 products are formed in parts, the stage-2 sums in two parts that stage 3
       joins, and each half of the scale product reads its own copy of the modulation bit.
   * - register file
     - A one-hot decode of the read address is registered at the AR handshake and the read
       data is an OR tree of gated words. The hop-set gather keeps its owed count as last
       cycle's value and two registered flags. The quality side subtracts the score inside the
       mean's product sum, forms the score step for both outcomes of the mean test, and reads
       kept copies of its operands, and its level and margin products are formed in halves.
       Each link registers its own EVM filter hit. A register write meets its index once, in a
       strobe per register that every link gates with its page match, and the AXI4-Lite slave
       loads its held address and data whenever the channel is ready.
   * - shared CORDIC
     - Each stage selects its adds from kept copies of the direction bit, each driving a few
       loads, and a subtraction adds the inverted step with a carry in.


Units
-----

Measured by ``make synth-units``. Each unit is synthesized on its own with ``syn/blx_unit.sdc``,
which gives every port of the unit the top's 40 percent budget. A path that enters or leaves a
unit is therefore timed more harshly than it is in the whole design, where most unit outputs come
straight from a register. ``blx_tracking`` builds the same netlist for both values of
``NUM_ANTENNAS``, and the units without that parameter have one row.

The acquisition pool rows come from ``make synth-units SYN_UNIT_FILTER=acq JOBS=3`` on the RTL
with the equal-halves correlation (one 13-tap correlator per antenna, the lag metric of twice
the weaker half and the lags +17 and +18 counted in the last windows). The scheduler, FFT and
hop sequencer rows come from ``make synth-units`` with ``SYN_UNIT_FILTER`` set to ``sched``,
``fft`` and ``hop`` in turn, in one work tree on the RTL of release 1.1. That RTL has the job descriptor and hop records with the erasure settings, the
hop sequencer's link index as a constant input, and the strong-lag search with its cold searches
ranked by M. These units gave exactly the figures of their earlier runs, and their layouts below
are from these netlists. The equalizer rows come from ``make synth-units SYN_UNIT_FILTER=eq JOBS=3`` on the RTL
with the split prep stage. That is the final equalizer RTL of release 1.1 (the burst test's
carried estimate, the decision's bin count out of reset, the MMSE reciprocal's lead output left
open, the decision's limit product in two parts and a copy of G per part of the bin path's CSI
products) with the prep stage cut into the modules ``blx_eq_prep``, ``blx_eq_turn``,
``blx_eq_noise`` and ``blx_eq_smooth``, and with the decision's factor table read through
saturated indices. The register counts are those of the unsplit RTL. The single build's worst
path is a low-half product of the bin path (``u_chan_est.u_bin_path.prod_rr_lo_i1`` from
``coef_re_for_re``, +12.2 ps), and the diversity build's the bin path's noise weight
(``u_chan_est.u_bin_path.weight_im_lo_g1`` from ``u_chan_est.u_prep.recip_im_copy``, +26.0 ps).
On the unsplit final RTL the same command gave 108,974 and 116,759 cells and +40 / +159 ps and
+7 / +170 ps, with the bin path's noise weight and the step's correlation sum as worst paths.
Before the last two changes of that RTL it gave +12.9 / +151 ps and +31.6 / +172 ps, with a
low-half product of the bin path and the decision's limit product as worst paths, and on release
1.1 itself, with its two kept register copies, 108,928 and 116,167 cells and +41 / +153 ps and
+32 / +134 ps (single and diversity). The tracking and
register file rows come from ``make synth-units SYN_UNIT_FILTER="track regs"`` on the RTL with LLR
erasure and the two register stages above together, and the demapper row from ``make synth-units
SYN_UNIT_FILTER=out`` on the RTL with LLR erasure. The release 1.0 figures of those units
were +51 / +108 ps (tracking), +260 / +325 ps (demapper), +194 / +204 ps and +173 / +140 ps
(register file, single and diversity) of netlist and estimate slack. The register file grew by the
erasure settings, the two counters per link and the erasure page. Before its read address was
registered, its worst path in the diversity build was again the read data from ``s_axil_araddr``
(+36 ps in a run on the RTL with erasure alone).

The equalizer grew by the decision unit, the burst judgement and three bits of state per stream.
Its release 1.0 figures were +31 / +170 ps (single) and +37 / +201 ps (diversity), and on the RTL
with LLR erasure before the two kept copies it gave +31 / +169 ps and +61 / +109 ps. Two release
multiplies of the equalizer moved with the new logic in the runs on the way (the pilot turn in
the estimator and the noise weight in the bin path, by up to 28 ps), and both were split anew.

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
     - 4,020
     - 1,117
     - 680
     - +387
     - +341
     - 0
   * - ``blx_sample_buf``
     - 6,550
     - 300
     - 9,679
     - +1,035
     - +1,072
     - 0
   * - ``blx_hop_seq`` (single)
     - 60,941
     - 12,354
     - 9,180
     - +79
     - +1
     - 0
   * - ``blx_hop_seq`` (diversity)
     - 43,630
     - 7,775
     - 6,248
     - +7
     - +59
     - 0
   * - ``blx_scheduler`` (single)
     - 57,986
     - 13,413
     - 9,753
     - +66
     - +81
     - 0
   * - ``blx_scheduler`` (diversity)
     - 35,129
     - 8,257
     - 6,035
     - +64
     - +9
     - 0
   * - ``blx_acq_pool`` (single)
     - 121,218
     - 27,343
     - 18,525
     - +211
     - +302
     - 0
   * - ``blx_acq_pool`` (diversity)
     - 175,334
     - 37,755
     - 26,584
     - +234
     - +231
     - 0
   * - ``blx_tracking``
     - 56,549
     - 13,836
     - 9,162
     - +137
     - +120
     - 0
   * - ``blx_fft`` (single)
     - 18,357
     - 3,796
     - 2,846
     - +32
     - +145
     - 0
   * - ``blx_fft`` (diversity)
     - 18,733
     - 3,906
     - 2,900
     - +75
     - +156
     - 0
   * - ``blx_equalizer`` (single)
     - 109,062
     - 16,982
     - 15,771
     - +12
     - +187
     - 0
   * - ``blx_equalizer`` (diversity)
     - 117,007
     - 19,430
     - 17,007
     - +26
     - +169
     - 0
   * - ``blx_demapper``
     - 9,626
     - 1,688
     - 1,840
     - +214
     - +268
     - 0
   * - ``blx_regfile`` (single)
     - 52,874
     - 11,622
     - 8,338
     - +144
     - +92
     - 0
   * - ``blx_regfile`` (diversity)
     - 28,155
     - 5,958
     - 4,377
     - +63
     - +56
     - 0

Every unit meets. The worst endpoints of the FFT and the hop sequencer start at ports (the FFT's
NCO phase step from ``trk_fft_job``, and the hop sequencer's link registers from ``regs_hop_cmd``
and ``init_busy``), which come from registers in the whole design.

The four-lag window search added about 1,550 registers to each acquisition engine (the last four
lags of every window, their metrics and cross terms, and the stages of the quarter test), which
took the pool 20 percent over its release area in both builds. The strong-lag search adds about
900 more per engine (the four lag metrics carried to the peak and kept there, and the stages of
the hit test), 11 percent of the pool's area in the single build and 7 percent in the diversity
build. In its first run, the gate that cleared the newest lag in front of the pair sum at a pass
start missed by 5 ps in the diversity build. Clearing that lag while the engine is idle took the
gate off the path, and the netlist slack went to +249 ps. The diversity pool's layout estimate
was only +1 ps, but its layout met with +339 ps at the slow corner. Ranking cold searches by M
carries M from the window stage to the peak and keeps it there, about 120 registers per engine,
and left both builds meeting with +190 ps and +227 ps on 142,154 and 214,473 cells.

The equal-halves correlation replaced each antenna's two 16-tap correlators by one of 13 taps,
and the shorter sums narrowed the correlation from 20 to 19 bits and every lag metric, cross term
and window sum by two bits. That took about 1,100 registers out of each engine in the single
build and 2,200 in the diversity build, which has two correlators per engine, although the lag
metric gained a stage for the comparison of the two halves' powers. The pool is now 15 percent
smaller than before in the single build and 19 percent smaller in the diversity build. The worst
path of both builds is a partial product of the carried CFO's scale (``scale_partial_q`` from
``scale_q``), which did not change. A run on the same RTL before the edge lags, which differs
only in the window stage's last two entries, gave 121,731 and 175,866 cells, +213 ps and +65 ps.
Its diversity figure was the strong-lag pair sum (``u_metric.pair_metric_p8`` from
``lag_strong_p7``), which the synthesis tool had built as a ripple of full adders behind a strong
flag with a fan-out of 57, and which did not recur.

Channel tracking
----------------

Decision-directed channel tracking (channel tracking section of the specification) adds to the
equalizer a RAM of 640 words of 36 bits, which synthesis builds from five ``fakeregfile_128x64``
macros, and the per-bin delays that hold each bin's mantissa and base until its decision and its
implied channel until the decisions' turn R is known. The figures below come from the tracking
RTL before its RAM enables checked their addresses (two comparators added after these runs, which
have not been synthesized), the register file's from the RTL with the two CFG fields, on the same
settings as above.

The macros grow from 43 to 48 in each build, and the area by 15 percent (single) and 21 percent (diversity) against the release.

.. list-table:: Units (``make synth-units SYN_UNIT_FILTER=eq JOBS=3``, register file from ``SYN_UNIT_FILTER="eq regs" JOBS=1``)
   :header-rows: 1

   * - Unit (build)
     - Cells
     - Registers
     - Area (um2)
     - Netlist slack (ps)
     - Estimate slack (ps)
     - Failing endpoints
   * - ``blx_equalizer`` (single)
     - 185,925
     - 34,637
     - 28,280
     - -91.9
     - +108
     - 2
   * - ``blx_equalizer`` (diversity)
     - 212,232
     - 46,646
     - 34,270
     - +83.9
     - +142
     - 0
   * - ``blx_regfile`` (single)
     - 53,793
     - 11,878
     - 8,530
     - +182.7
     - +132
     - 0
   * - ``blx_regfile`` (diversity)
     - 28,661
     - 6,086
     - 4,466
     - -33.0
     - +13
     - 24

The equalizer grew from 108,974 to 185,925 cells in the single build and from 116,759 to 212,232
in the diversity build, and its registers from 16,982 to 34,637 and from 19,430 to 46,646. Most of
the registers are the fixed delays, 17 or 20 stages of each bin's record before its decision and
53 or 73 stages of its implied channel, base and erasure bit before the write pass, which a RAM
would hold in far less area.

The single equalizer's two failing endpoints are not tracking's but the release's interpolation
product (``u_chan_est.u_bin_path.prod_ri_lo_i1`` from ``coef_re_for_im``, -91.9 ps), which met at
the release and in the whole design here, and missed by 7.0 ps in one earlier diversity run. The
run before the last change gave -44.6 ps on the pilot turn of the estimator
(``u_chan_est.u_prep.u_turn.ref_im_sin_e4``), another release path. Neither has been mended yet.
Tracking's own products took four rounds. A 16 by 16 bit product behind a table read missed by
334 ps, a product on half of a phasor still missed by up to 65 ps in the whole design, and a
42-bit accumulation built as a ripple of full adders missed by 154 ps. The phasor products are
now formed in six pieces and the correlation products in four, each piece on its own copies of
both operand parts and joined a stage later, the correlation is accumulated in two halves with a
registered carry, and the realignment takes the pilot exponent from cycle 9, which left the stage
for the join without moving the blend.

Layouts and equivalence checks of the same netlists (``make pnr JOBS=2`` and ``make equiv JOBS=2``,
``JOBS=3`` for the diversity equalizer's check, one ``PNR_RUNS`` or ``EQ_RUNS`` each), slacks in ps
after extraction:

.. list-table::
   :header-rows: 1

   * - Unit (build)
     - Layout
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Equivalence
   * - ``blx_equalizer`` (single)
     - pass
     - 197.9
     - 41.0
     - 921.5
     - 16.7
     - pass, 458 s, dont_care
   * - ``blx_equalizer`` (diversity)
     - pass
     - 55.5
     - 52.6
     - 860.4
     - 15.5
     - pass, 193 s, dont_care
   * - ``blx_regfile`` (single)
     - pass
     - 239.4
     - 74.8
     - 416.7
     - 25.6
     - pass, 163 s, free
   * - ``blx_regfile`` (diversity)
     - pass
     - 316.4
     - 79.1
     - 403.9
     - 26.3
     - pass, 64 s, free

Every run reached GDS with every signal net routed and no DRC violation left by the router.
The diversity equalizer's worst setup path at the slow corner enters at a port under the unit
constraints' input budget, and its worst register-to-register path has +259.8 ps (+307.0 ps in the
single build). With a load of 30 to 50 on the eight cores the equalizer runs took about 34 minutes
each. The equalizer is checked with ``dont_care``, because its reference holds the release's x
constants and the tracking RAM's five banks let the wrapper's read select index past its last bank.
An earlier layout of the single equalizer, on the RTL before the last three timing changes
(178,304 cells, netlist slack +2.3 ps), passed with +251.9 / +50.5 / +932.3 / +19.7 ps.

The diversity register file misses on 24 endpoints of the shadow configuration, on the path from
the input ``init_busy`` through the write handshake into ``shadow_q`` under the unit constraints'
input budget (the release had +63 ps there). The two tracking fields add four bits to every link's
CFG write. In the whole design ``init_busy`` comes from a register and the path meets.

The unit runs, layouts and equivalence checks of the equalizer and the register file above were
run again on the final tracking RTL below.

Final tracking RTL
~~~~~~~~~~~~~~~~~~

The final tracking RTL splits the tracking update into ``blx_eq_track_implied``,
``blx_eq_track_angle`` and ``blx_eq_track_write``, forms the decisions' unit phasor R in
``blx_eq_phasor``, which the common phase step now shares, and reads the predicted turn's sine from
the cosine table a quarter turn back. The split keeps every register as it was, and the shared
phasor and the single table change no output. The equalizer runs are on commit 197e69e. The
register file runs are on commit 5fc207d, and its RTL, with the tracking fields of CFG, is the
same at 197e69e. Later changes to the register file are not in these figures. Each unit was synthesized with ``make synth-units JOBS=2`` and ``SYN_UNIT_FILTER``
set to ``eq`` or ``regs``, laid out with ``make pnr JOBS=2 NUM_CORES=2``, one run at a time, and
checked with ``make equiv JOBS=2``.

.. list-table:: Units, final tracking RTL
   :header-rows: 1

   * - Unit (build)
     - Cells
     - Registers
     - Area (um2)
     - Netlist slack (ps)
     - Estimate slack (ps)
     - Failing endpoints
   * - ``blx_equalizer`` (single)
     - 187,222
     - 34,831
     - 28,436
     - -45.4
     - +114
     - 3
   * - ``blx_equalizer`` (diversity)
     - 212,729
     - 46,872
     - 34,381
     - +97.8
     - +169
     - 0
   * - ``blx_regfile`` (single)
     - 53,793
     - 11,878
     - 8,530
     - +182.7
     - +132
     - 0
   * - ``blx_regfile`` (diversity)
     - 28,660
     - 6,086
     - 4,467
     - +130.4
     - +194
     - 0

The single equalizer misses in the netlist on three endpoints of the release's bin path. Two are
the interpolation product (``u_chan_est.u_bin_path.prod_ri_lo_i1`` from ``coef_re_for_im``,
-45.4 ps and -24.5 ps) and one the noise weight (``u_chan_est.u_bin_path.weight_im_hi_g1`` from
``u_chan_est.u_prep.recip_im_copy``, -10.9 ps). The synthesis tool built the product's sum as a
ripple of full adders, as in the earlier run (-91.9 ps), and the estimate and the layout meet
with room, so the path was not changed. No tracking path fails. The diversity equalizer's worst
endpoint is the decision angle's accumulator term (``u_track.u_update.u_angle.term_re_high_u8``
from ``term_re_u7``, +97.8 ps). The register file's diversity build, which missed by 33.0 ps on
``shadow_q`` in the earlier run, now meets.

.. list-table:: Layouts and equivalence, final tracking RTL (slacks and TNS in ps after extraction)
   :header-rows: 1

   * - Unit (build)
     - Layout
     - WC setup
     - Setup TNS
     - WC hold
     - BC setup
     - BC hold
     - Cell area (um2)
     - Router DRC
     - Equivalence
   * - ``blx_equalizer`` (single)
     - pass
     - 231.2
     - 0
     - 51.3
     - 929.1
     - 8.0
     - 32,081
     - 0
     - pass, 601 s, dont_care
   * - ``blx_equalizer`` (diversity)
     - pass
     - 231.3
     - 0
     - 48.2
     - 920.7
     - 11.5
     - 40,039
     - 0
     - pass, 233 s, dont_care
   * - ``blx_regfile`` (single)
     - pass
     - 163.9
     - 0
     - 71.5
     - 404.5
     - 24.7
     - 11,620
     - 0
     - pass, 126 s, free
   * - ``blx_regfile`` (diversity)
     - pass
     - 218.4
     - 0
     - 71.2
     - 419.3
     - 26.6
     - 5,934
     - 0
     - pass, 60 s, free

The cell area is the placed standard cells with the clock tree, buffers and fill, macros left out
(the equalizer's 13 macros add 2,222 um2). Every run reached GDS with every signal net routed,
and the equalizer is checked with ``dont_care`` for the reasons given above. Under a load of 25
to 60 on the eight cores the equalizer layouts took 37 minutes (single) and 18 minutes
(diversity), and the register file's about 7 and 5 minutes.

Layout
------

We lay the receiver out unit by unit. Each run takes the netlist of one unit from ``make
synth-units``, and every run uses the same flow settings (``syn/config.mk``) and the same
constraints (``syn/blx_unit.sdc``), so a setting that one unit needs is carried by all of them.
The one exception is the register file's setup margin in hold repair (Reset release, Register
file). We do it this way for three reasons:

- A unit that a designer changes can be laid out again on its own, and the sixteen runs of two
  cores each share the machine with the rest of the team. Under that load a run took from 2
  minutes (the demapper, 9,600 cells) to about an hour (the largest units).
- The units are cut where the RTL registers most signals on at least one side, so the paths that
  a unit run cannot see are short.
- The unit SDC is stricter than the whole design at every port, as described below.

The unit SDC gives every input and output 40 percent of the period for setup, which is harsher
than the whole design, where most unit outputs come straight from a register. For hold it gives a
minimum delay of 20 ps from the ideal clock edge, while the unit's own registers sit about 260 ps
behind the clock tree at the slow corner. Every short input path therefore needs hold buffers that
the whole design would not need, and a unit with many input bits (the scheduler has over 10,000)
needs more than the flow's buffer cap allows. The flow's hold repair therefore runs once more
after the clock tree, with a 30 ps margin, a higher cap and the library's hold buffers (Synthesis
and layout, section Hold repair after the clock tree). The constraints are unchanged. What a unit
run cannot show is the wiring and clock skew between units, which only a layout of the whole
design (443,000 cells in ``make synth-single``, not yet laid out) will check.

Measured by ``make pnr`` with ``PNR_RUNS`` set to the sixteen unit runs below, each from a
netlist of ``make synth-units`` and ``syn/blx_unit.sdc``. Which RTL and which netlist each row
comes from is given below the table. A run passes when the flow reaches GDS with every signal net
routed, no DRC violation left by the router, and no negative setup, hold, recovery or removal slack
at the slow (WC) or fast (BC) corner. Slacks are in ps after extraction, over all paths, ports
included. The last column says whether the run timed the release of the unit's reset (Reset
release, below). Where it did, the setup and hold figures include the recovery and removal checks,
which that section gives on their own.

.. list-table::
   :header-rows: 1

   * - Unit (build)
     - Result
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Reset release
   * - ``blx_ingest``
     - pass
     - 39.2
     - 85.0
     - 273.4
     - 28.3
     - timed
   * - ``blx_sample_buf``
     - pass
     - 165.3
     - 92.2
     - 879.7
     - 33.9
     - timed
   * - ``blx_hop_seq`` (single)
     - pass
     - 148.4
     - 99.9
     - 887.0
     - 25.0
     - timed
   * - ``blx_hop_seq`` (diversity)
     - pass
     - 31.6
     - 99.3
     - 837.3
     - 22.8
     - timed
   * - ``blx_scheduler`` (single)
     - pass
     - 28.8
     - 99.6
     - 838.2
     - 26.8
     - timed
   * - ``blx_scheduler`` (diversity)
     - pass
     - 45.8
     - 105.5
     - 846.3
     - 25.4
     - timed
   * - ``blx_acq_pool`` (single)
     - pass
     - 286.6
     - 87.0
     - 395.9
     - 18.3
     - timed
   * - ``blx_acq_pool`` (diversity)
     - pass
     - 302.1
     - 95.9
     - 402.4
     - 17.8
     - timed
   * - ``blx_tracking``
     - pass
     - 122.7
     - 97.9
     - 863.3
     - 25.3
     - timed
   * - ``blx_fft`` (single)
     - pass
     - 110.9
     - 74.6
     - 417.4
     - 26.5
     - timed
   * - ``blx_fft`` (diversity)
     - pass
     - 122.9
     - 77.0
     - 417.2
     - 25.9
     - timed
   * - ``blx_equalizer`` (single)
     - pass
     - 366.4
     - 48.9
     - 1005.6
     - 22.4
     - timed
   * - ``blx_equalizer`` (diversity)
     - pass
     - 308.3
     - 47.3
     - 966.7
     - 16.4
     - timed
   * - ``blx_demapper``
     - pass
     - 350.9
     - 57.4
     - 414.5
     - 24.5
     - timed
   * - ``blx_regfile`` (single)
     - pass
     - 109.9
     - 91.7
     - 369.3
     - 22.5
     - timed
   * - ``blx_regfile`` (diversity)
     - pass
     - 163.4
     - 82.3
     - 383.6
     - 21.7
     - timed

Every unit passes. The rows come from these runs:

.. list-table::
   :header-rows: 1

   * - Rows
     - RTL and netlist
     - Command
   * - scheduler, hop sequencer, acquisition pool, FFT, equalizer and register file (both
       builds), tracking and demapper
     - commit 853eb80, the stages cut for margin, netlists of the table in Stages cut for margin
       (below)
     - ``make -j4 pnr JOBS=2`` or ``make -j5 pnr JOBS=2``, four or five runs side by side
   * - ingest and sample buffer
     - commit 63d973f, whose RTL and unit constraints are those of f599219, netlists of the Reset
       release table
     - ``make pnr JOBS=3 PNR_RUNS=<run>``, three runs side by side (Reset release, below)

Every row now comes from a run that times the reset release. The paragraphs below give the
figures of earlier runs on the way to these rows, all of them with ``rst_n`` false-pathed. On the
unsplit final RTL the equalizer gave +340.1 / +47.4 / +981.3 / +22.8 ps (single) and
+168.2 / +48.6 / +924.4 / +22.1 ps (diversity). On the RTL of release 1.1 the acquisition pool gave
+191.1 / +95.6 / +378.6 / +21.3 ps (single) and +308.5 / +78.9 / +420.3 / +20.4 ps (diversity). On
the RTL with the carried estimate but before
the decision's product split and the bin path's copies, the equalizer gave +239.7 / +51.7 /
+938.5 / +24.2 ps (single) and +322.0 / +54.6 / +993.0 / +23.2 ps (diversity). On that later RTL the scheduler,
the acquisition pool of release 1.1 and the hop sequencer were synthesized again, and their
netlists came out byte for
byte the same, so their rows hold for it as well. On the RTL with LLR erasure and the two
register stages, with ``rst_n`` false-pathed, the register file gave +146.7 / +99.7 / +405.5 /
+23.5 ps (single) and +279.8 / +78.6 / +400.3 / +27.0 ps (diversity). The diversity run of
tracking gave the same
figures as the single one, and the single-build acquisition pool and the hop sequencer gave the
figures of their earlier layouts on the same RTL.

On the RTL before the job descriptor grew by the erasure settings, the scheduler
gave +145.4 / +112.8 / +880.7 / +28.1 ps (single) and +107.7 / +106.3 / +862.4 / +25.3 ps
(diversity), and the FFT +132.1 / +84.7 / +416.2 / +24.6 ps and +108.6 / +76.4 / +420.0 / +22.5 ps.
The diversity scheduler now keeps only +5.4 ps of setup slack at the slow corner. That path runs
from the input ``hop_info_cur`` to ``head_limit_span_s1`` and carries the unit SDC's 40 percent
input budget, while its worst register-to-register path has +327.4 ps. The diversity acquisition
pool gave +339.3 / +78.8 / +421.6 / +19.4 ps on its netlist before cold searches were ranked by M.
With a load of 12 to 25 on the eight cores, the scheduler runs took 20 and 14 minutes, the FFT runs
3 and 2 minutes, the acquisition pool 9 minutes (single) and 10 minutes (diversity, 331,814 signal
nets), the hop sequencer 7 and 3 minutes, and the equalizer 6 minutes each. With a load of 40 to
55, the equalizer runs on the split RTL took 20 minutes (single) and 12 minutes (diversity). The
diversity pool's run needed 5.4 GB of disk before its intermediate files were deleted. On the RTL
with the equal-halves correlation the pool's layouts took 27 minutes (single, 185,913 signal nets)
and 33 minutes (diversity, 269,654 signal nets), side by side under a load of about 40 on the eight
cores. Both have their worst setup path at a port (+341.9 ps and +370.8 ps under the 40 percent
budget), and their worst register-to-register paths have +461.1 ps and +474.6 ps at the slow
corner. On the same RTL before the lags +17 and +18 counted, the two layouts gave +363.6 / +87.8 /
+419.1 / +23.1 ps (single) and +363.6 / +73.5 / +423.4 / +20.2 ps (diversity).

On the RTL with LLR erasure before its two kept register copies, the equalizer
gave +200.2 / +47.9 / +873.4 / +23.5 ps (single) and +243.3 / +55.1 / +932.7 / +21.4 ps
(diversity). At release 1.0 it gave +287.1 / +52.7 / +949.3 / +20.4 ps (single)
and +288.6 / +44.5 / +953.9 / +24.8 ps (diversity), tracking +124.4 / +107.8 / +861.4 / +25.3 ps,
the demapper +339.9 / +57.2 / +417.8 / +23.6 ps, and the register
file +72.5 / +107.6 / +389.6 / +26.1 ps and +333.8 / +80.3 / +406.7 / +27.6 ps (single and
diversity).

The scheduler used to miss on paths from ``ingest_count``, whose bits fed 32-bit comparisons
(``not_after``) behind the 1,042 ps input budget and also reached registers by short paths, so hold
buffers on those inputs cost the setup that the long paths lacked (-7.8 ps setup and -45.7 ps hold
in the single build). It now registers ``ingest_count``, ``init_busy`` and ``hop_sched_event`` on
entry, so every bit of those ports reaches one register by a short path and the comparisons start
at a register.

The sample buffer is laid out whole with its 32 ``fakeregfile_128x64`` macros, and it passes once M5
is kept off the column of macro pins. The macro's abstract has all of its signal pins on one edge in
M4, 0.024 um squares every 0.144 um, and M4 supply rails 0.096 um wide every 0.384 um that start
0.024 um inside that edge. A wire of the rails' width needs 0.072 um of space on M4, and five pins
in every eight lie closer than that to a rail, two of them in line with it. Any metal that reaches
past such a pin is a violation. Left to itself, the router dropped vias from M5 straight onto the
pins. Their M4 pads stuck out towards the rails, and their M5 pads touched those of the next pin.
With the stock 2 um halo, ``make pnr`` stopped at the router with 2,392 violations and unrouted
nets, and its report (``5_route_drc.rpt``) put 2,356 of them within 0.1 um of a pin column. A 5 um
halo, tried earlier, still left 1,151, so more room between the macros was not the cure.

``syn/macro_pin_keepout.tcl`` places an M5 routing blockage over the pin column of each
``fakeregfile_128x64``, 0.1 um beyond the pins on every side, before global routing. The router then
reaches each pin along M4 from outside the macro. The flow leaves the blockages out of the final
DEF, and they draw nothing in the GDS. No other macro in the design is touched. The placement of the
macros is still the macro placer's own. Its warning that about 19 wires too many must pass between
the macros did not stop the route from closing. With a 5 um halo
(``MACRO_PLACE_HALO="5 5" make pnr``) the placer gave no such warning, and the sample buffer passed
as well, with +311.0 ps (WC setup), +136.6 ps (WC hold), +931.9 ps (BC setup) and +37.4 ps (BC
hold). The table gives the run with the stock 2 um halo, which all units share. The demapper, laid
out again with the hook in place, gave the same figures as before.

Reset release
~~~~~~~~~~~~~

Inside the block every unit's ``rst_n`` is the synchronized reset, which the synchronizer
releases on a clock edge. ``blx_unit.sdc`` therefore gives ``rst_n`` the input delays of every
other port (1,042 ps late, 20 ps early) and no exception, and each unit run checks recovery and
removal at every asynchronous clear, at both corners. The top constraints keep their false path on
the ``rst_n`` pad, which reaches only the synchronizer's two flops. The release from the
synchronizer's flop to the clears of the whole block, about 83,000 flop bits, is timed only when
the whole design is laid out, and that has not been done.

The timer checks recovery and removal by default and files them under the path group
``asynchronous``, so the setup and hold figures of these runs include them, and the sign-off
report also gives them on their own. The removal check acts like the hold check of any other
input. With the 20 ps minimum delay the release would reach the clears before the clock tree
does, so the flow's hold repair pads the reset net. In the single equalizer, for example, the earliest release at
the slow corner reaches ``u_track.u_update.u_write.ram_write_valid`` after 779 ps, through 23
buffers of which hold repair put in 14, against a removal limit of 419 ps behind a clock tree of
329 ps. No setting or constraint had to change for this.

The ingest and the sample buffer (with the equalizers and the demapper, whose later runs are
under Changed units) were synthesized and laid out again on commit 834632a, whose RTL and unit constraints are those of f599219, and the layouts were
repeated unchanged on commit 63d973f, which only adds the counts of checked pins to the sign-off
report. The commands were ``make synth-units SYN_UNIT_FILTER="ingest sample_buf out eq fft"
JOBS=3``, then ``make pnr JOBS=3 PNR_RUNS=<run>`` and ``make equiv JOBS=3 EQ_RUNS=<run>`` for each
run, in three queues side by side, under a load of about 6 on the eight cores. Synthesis of all
seven runs took 26 s. The FFT's figures come from its later RTL and are given further below.

.. list-table:: Synthesis, commit f599219
   :header-rows: 1

   * - Unit (build)
     - Cells
     - Registers
     - Area (um2)
     - Netlist slack (ps)
     - Estimate slack (ps)
     - Failing endpoints
   * - ``blx_ingest``
     - 4,017
     - 1,117
     - 678
     - +329.0
     - +312
     - 0
   * - ``blx_sample_buf``
     - 6,550
     - 300
     - 9,679
     - +1,035.1
     - +1,072
     - 0
   * - ``blx_equalizer`` (single)
     - 187,222
     - 34,831
     - 28,436
     - -45.4
     - +114
     - 3
   * - ``blx_equalizer`` (diversity)
     - 212,729
     - 46,872
     - 34,381
     - +97.8
     - +169
     - 0
   * - ``blx_demapper``
     - 9,695
     - 1,697
     - 1,846
     - +250.0
     - +317
     - 0

The equalizer's netlists give the synthesis figures of Final tracking RTL again, and its single build misses in
the netlist on the same three release paths, which the layout meets. Every run below reached GDS
with every signal net routed and no DRC violation left by the router, and every routed netlist
was proved equal to its RTL. Setup and hold are in the layout table above. Slacks are in ps after
extraction, and the cleared flops are the asynchronous clears that carry a check at both corners.

.. list-table:: Reset release, layouts and equivalence, commit 63d973f
   :header-rows: 1

   * - Unit (build)
     - Cleared flops
     - WC recovery
     - WC removal
     - BC recovery
     - BC removal
     - Layout (s)
     - Equivalence (s)
   * - ``blx_ingest``
     - 1,027
     - 1,013.1
     - 111.3
     - 1,262.1
     - 34.9
     - 32
     - 1, free
   * - ``blx_sample_buf``
     - 10
     - 1,256.3
     - 166.0
     - 1,397.8
     - 55.1
     - 64
     - 2, free
   * - ``blx_equalizer`` (single)
     - 4,481
     - 532.2
     - 359.4
     - 1,044.9
     - 131.4
     - 229
     - 88, dont_care
   * - ``blx_equalizer`` (diversity)
     - 2,505
     - 337.3
     - 456.2
     - 949.9
     - 188.0
     - 266
     - 93, dont_care
   * - ``blx_demapper``
     - 95
     - 914.4
     - 167.9
     - 1,216.0
     - 63.6
     - 37
     - 10, free

The runs on commit 834632a gave the same slacks, and took 33 to 279 s per layout and 2 to 97 s
per check. The ingest and the demapper lost most setup slack against their earlier layouts, both
on paths from port to port that carry both 40 percent budgets. The ingest's worst path now runs
from ``rst_n`` through the reset's hold buffers to ``s_axis_sample_tready``, which the reset level
holds low (+39.2 ps at WC). It was not timed while ``rst_n`` was false-pathed, and in the whole
design it starts at the synchronizer's flop. The demapper's runs from ``init_busy`` to
``sched_demap_drop_ready`` (+89.4 ps). The equalizers' netlists are those of Final tracking RTL,
and their worst setup path is now a port path from ``fft_exp_valid`` to
``u_chan_est.u_prep.job_e1``, with +248.7 ps where that layout gave +231.2 ps (single) and
+174.5 ps where it gave +231.3 ps (diversity). Their reset paths keep at least +337.3 ps of
recovery slack at WC. Each cleared flop of ASAP7 (``DFFASRHQNx1``) also has a set
pin, which is tied off and has no check. Only part of each unit's registers is cleared, because
the data paths have no reset.

Register file
^^^^^^^^^^^^^

The register file was synthesized and laid out again on the RTL and unit constraints of commit
b307cd3, where the hop-set gather books a hop at the reclaim of its slot. That added about 6,300
flops: per link a 166-bit held descriptor, a 23-bit owed count and a hold counter. The commands
were ``make synth-units SYN_UNIT_FILTER=regs JOBS=3``, ``make pnr JOBS=3 PNR_RUNS="unit-regs-single
unit-regs-diversity"`` with the layout settings of commit 6de6644, the two runs side by side, and
``make equiv JOBS=3 EQ_RUNS="unit-regs-single unit-regs-diversity"``, under a load of about 5 on
the eight cores.

.. list-table:: Synthesis of the register file, commit b307cd3
   :header-rows: 1

   * - Build
     - Cells
     - Registers
     - Area (um2)
     - Netlist slack (ps)
     - Estimate slack (ps)
     - Failing endpoints
   * - single
     - 171,890
     - 40,735
     - 30,789
     - +135.7
     - +46
     - 0
   * - diversity
     - 93,489
     - 21,805
     - 17,758
     - -113.8
     - +9
     - 7

The seven failing endpoints of the diversity netlist are bits of the gather's owed count
(``u_hopset_quality.u_gather.g_link[N].g_used.owed_q``), all from the input ``hop_regs_apply``.
That port drives several hundred loads of its link's slots and held descriptor before it reaches
the count's carry chain, and the unit SDC gives it 1,042 ps of the period outside the unit. In the
whole design ``hop_regs_apply`` is the hop sequencer's ``apply_q`` register of each link, so the
path starts at a clock-to-output delay instead and has about 900 ps more than the unit run gives
it. It cannot miss there, and the estimate slack and the layout below meet even under the unit
SDC, so the RTL was left as it is.

With the settings that every other unit uses, the single build missed setup at the slow corner
by 72.3 ps, with +72.9 ps of WC hold, +410.6 ps of BC setup and +25.2 ps of BC hold. Its worst
path ran from ``s_axil_awaddr[11]`` through the acknowledge decode to
``u_link_stats.g_link[31].g_used.status_q[1]``, the went_cold bit of a link's interrupt status.
The same D pin takes the cause from ``hop_stats_events`` with its 20 ps minimum delay, so hold
repair put seven ``HB4xp67`` cells and three buffers (about 860 ps) in front of it, and about 540
ps more along the path for other ends. Hold repair may spend setup slack down to the setup margin,
which was 0. After global routing the unit had 0.03 ps of setup slack left, and detailed routing
took it to -72.3 ps. For the register file's runs, ``syn/config.mk`` now sets the setup margin to
100 ps, and ``hold_repair.tcl`` passes it to the second hold repair, so hold repair keeps 100 ps
of setup slack wherever it pads. The single build's worst setup path is then a port path from
``eq_stats_erase_link[2]`` to ``u_link_stats.g_link[30].g_used.erased_q[4]`` (+46.4 ps at WC), and
its worst register-to-register path has +247.1 ps. The diversity build had passed without the
margin (+109.9 / +104.8 / +324.9 / +21.3 ps) and was laid out again with it.

Both runs reached GDS with every signal net routed and no DRC violation left by the router, and
both routed netlists were proved equal to the RTL. Setup and hold are in the layout table above.

.. list-table:: Reset release of the register file, layouts and equivalence, commit b307cd3
   :header-rows: 1

   * - Build
     - Cleared flops
     - WC recovery
     - WC removal
     - BC recovery
     - BC removal
     - Layout (s)
     - Equivalence (s)
   * - single
     - 38,451
     - 462.8
     - 224.4
     - 1,026.4
     - 76.7
     - 366
     - 72, dont_care
   * - diversity
     - 19,538
     - 287.9
     - 235.4
     - 945.4
     - 81.2
     - 180
     - 36, dont_care

An earlier pair of runs with the same settings, before only the comments of ``syn/config.mk``
were reworded, gave the same slacks in 326 s and 141 s, and its checks took 72 s and 34 s.

Changed units
^^^^^^^^^^^^^

The hop sequencer, scheduler, acquisition pool, tracking, equalizer and demapper changed with the
start, stop, run-count, window-watch and lost-symbol rules, and were synthesized and laid out
again with ``make synth-units``, ``make pnr JOBS=2`` or ``JOBS=3`` (two to three runs side by side)
and ``make equiv``, under a load of about 4 to 7 on the eight cores. The hop sequencer and
tracking netlists come from commit 8940893, the scheduler's from a1f1e02, the acquisition pool's
from a1f1e02, and tracking, the equalizer and the demapper again from e3f835a, where the lost flag
reached them. A later ``make synth-units SYN_UNIT_FILTER="hop sched track"`` on commit 75f9dbc
gave netlists byte-identical to those laid out. Every layout took 1 to 5 minutes and every check
under 2.5 minutes.

.. list-table:: Synthesis of the changed units
   :header-rows: 1

   * - Unit (build)
     - Cells
     - Registers
     - Netlist slack (ps)
     - Estimate slack (ps)
     - Failing endpoints
   * - ``blx_hop_seq`` (single)
     - 83,935
     - 17,115
     - +56.6
     - +32
     - 0
   * - ``blx_hop_seq`` (diversity)
     - 55,966
     - 10,323
     - +11.4
     - +7
     - 0
   * - ``blx_scheduler`` (single)
     - 61,362
     - 14,025
     - +67.8
     - +5
     - 0
   * - ``blx_scheduler`` (diversity)
     - 37,200
     - 8,565
     - +25.1
     - +20
     - 0
   * - ``blx_acq_pool`` (single)
     - 124,923
     - 27,624
     - +187.9
     - +150
     - 0
   * - ``blx_acq_pool`` (diversity)
     - 181,380
     - 38,264
     - +211.9
     - +181
     - 0
   * - ``blx_tracking``
     - 57,347
     - 13,976
     - -70.8
     - +29
     - 338
   * - ``blx_equalizer`` (single)
     - 187,511
     - 34,850
     - +27.4
     - +129
     - 0
   * - ``blx_equalizer`` (diversity)
     - 213,303
     - 46,895
     - +83.7
     - +138
     - 0
   * - ``blx_demapper``
     - 9,816
     - 1,738
     - +231.5
     - +301
     - 0

Tracking misses in its unit netlist on 338 endpoints, and its layout meets with +142.2 ps at WC.
Its two builds give the same netlist, because tracking has no antenna parameter, so one run
stands for both. Every run below reached GDS with every signal net routed and no DRC violation
left by the router, and every routed netlist was proved equal to its RTL.

.. list-table:: Reset release of the changed units
   :header-rows: 1

   * - Unit (build)
     - Cleared flops
     - WC recovery
     - WC removal
     - BC recovery
     - BC removal
     - Equivalence (s)
   * - ``blx_hop_seq`` (single)
     - 15,196
     - 436.8
     - 264.7
     - 998.2
     - 96.6
     - 40, dont_care
   * - ``blx_hop_seq`` (diversity)
     - 9,114
     - 499.5
     - 186.7
     - 1,035.3
     - 68.9
     - 23, dont_care
   * - ``blx_scheduler`` (single)
     - 14,025
     - 622.7
     - 191.5
     - 1,085.0
     - 67.2
     - 49, free
   * - ``blx_scheduler`` (diversity)
     - 8,565
     - 536.4
     - 235.6
     - 1,053.2
     - 81.1
     - 33, free
   * - ``blx_acq_pool`` (single)
     - 283
     - 905.1
     - 261.5
     - 1,232.4
     - 93.8
     - 81, dont_care
   * - ``blx_acq_pool`` (diversity)
     - 259
     - 536.3
     - 293.0
     - 1,047.8
     - 116.6
     - 108, dont_care
   * - ``blx_tracking``
     - 9,675
     - 320.0
     - 252.8
     - 949.7
     - 92.0
     - 25, free
   * - ``blx_equalizer`` (single)
     - 4,481
     - 692.0
     - 356.0
     - 1,115.8
     - 149.0
     - 134, dont_care
   * - ``blx_equalizer`` (diversity)
     - 2,506
     - 480.0
     - 439.1
     - 1,021.0
     - 184.6
     - 139, dont_care
   * - ``blx_demapper``
     - 103
     - 1,194.2
     - 195.0
     - 1,364.6
     - 78.8
     - 9, free

The first equivalence checks of the equalizer's two layouts ended with no answer, because the disk
filled during the check. They were run again with space freed and passed.

FFT
^^^

The FFT was synthesized and laid out again on commit 441ec4c, whose feed checks each read
against the ingest's count of the job's stream (FFT section of the specification). The check
forms the sign of win_start + 119 - count from win_start, the inverted count and 120 in
carry-save form, and takes the carry into the sign bit from a comparison tree over 4-bit groups,
which gives exactly the bits of the plain sum. A job at the port and the stored job are checked
side by side, so the port's valid only picks the result. The commands were ``make synth-units
SYN_UNIT_FILTER=fft JOBS=3``, ``make pnr PNR_RUNS="unit-fft-single unit-fft-diversity" JOBS=3``
and ``make equiv EQ_RUNS="unit-fft-single unit-fft-diversity" JOBS=3``, one after another, with
top-level tests running beside them under a load of about 6 to 9 on the eight cores. Synthesis of
both builds took 7 s, and the two layouts ran one after the other.

.. list-table:: FFT synthesis, commit 441ec4c
   :header-rows: 1

   * - Unit (build)
     - Cells
     - Registers
     - Area (um2)
     - Netlist slack (ps)
     - Estimate slack (ps)
     - Failing endpoints
   * - ``blx_fft`` (single)
     - 20,991
     - 3,919
     - 3,179
     - +82.6
     - +205
     - 0
   * - ``blx_fft`` (diversity)
     - 21,676
     - 4,085
     - 3,273
     - +72.3
     - +176
     - 0

The worst endpoint of both builds is the NCO phase step from the port (``u_feed.lane_phase`` from
``trk_fft_job``). The read check's worst endpoints are ``u_feed.main_lost_q`` at +191.1 ps from
the port in the single build and +221.8 ps from ``u_feed.pending_valid`` in the diversity build.

.. list-table:: FFT reset release, layouts and equivalence, commit 441ec4c
   :header-rows: 1

   * - Unit (build)
     - Cleared flops
     - WC recovery
     - WC removal
     - BC recovery
     - BC removal
     - Layout (s)
     - Equivalence (s)
   * - ``blx_fft`` (single)
     - 197
     - 1,039.1
     - 166.3
     - 1,296.3
     - 56.1
     - 76
     - 7, dont_care
   * - ``blx_fft`` (diversity)
     - 202
     - 927.1
     - 195.5
     - 1,238.3
     - 67.0
     - 70
     - 9, dont_care

Every layout here is a full run from its netlist. The tree holds no ECO or metal-change script or
patch, so none has to be kept apart from the build.

Equivalence
-----------

Measured by ``make equiv`` with ``EQ_RUNS`` set to the routed runs above, each check on the
layout of its row there and so on the same RTL, except where said below. Each routed netlist, with
its clock tree, hold buffers and repairs, is proved equal to a reference that synthesis writes
from the RTL, with the synthesis stages as hints. Registers are matched freely, and the netlist
must act as the RTL does from some power-up state of the RTL. Where the RTL can give an x (an
index past the end of an array, or an ``'x`` default), that x may take any value, and the last
column says so (``dont_care``). Only a proof passes: a difference or an open result fails.

.. list-table::
   :header-rows: 1

   * - Unit (build)
     - Result
     - Seconds
     - x of the RTL
   * - ``blx_ingest``
     - pass
     - 1
     - free
   * - ``blx_sample_buf``
     - pass
     - 2
     - free
   * - ``blx_hop_seq`` (single)
     - pass
     - 54
     - dont_care
   * - ``blx_hop_seq`` (diversity)
     - pass
     - 33
     - dont_care
   * - ``blx_scheduler`` (single)
     - pass
     - 38
     - free
   * - ``blx_scheduler`` (diversity)
     - pass
     - 48
     - free
   * - ``blx_acq_pool`` (single)
     - pass
     - 97
     - dont_care
   * - ``blx_acq_pool`` (diversity)
     - pass
     - 155
     - dont_care
   * - ``blx_tracking``
     - pass
     - 33
     - free
   * - ``blx_fft`` (single)
     - pass
     - 21
     - dont_care
   * - ``blx_fft`` (diversity)
     - pass
     - 22
     - dont_care
   * - ``blx_equalizer`` (single)
     - pass
     - 139
     - dont_care
   * - ``blx_equalizer`` (diversity)
     - pass
     - 155
     - dont_care
   * - ``blx_demapper``
     - pass
     - 14
     - free
   * - ``blx_regfile`` (single)
     - pass
     - 115
     - dont_care
   * - ``blx_regfile`` (diversity)
     - pass
     - 64
     - dont_care

Every routed netlist is equal to its RTL. The rows of the fourteen changed runs come from ``make
-j3 equiv EQ_RUNS=<runs> JOBS=2`` on the layouts of Stages cut for margin (below), started as the
layouts finished, with layouts and syntheses beside them. The ingest and sample buffer rows come
from ``make equiv JOBS=3 EQ_RUNS=<run>`` on the layouts of Reset release, each started when its
layout finished. The register file's reference names an x index and the padded read data of
the quality table's macros, so it is checked with ``dont_care``. The diversity
acquisition pool and equalizer, the largest units, took the longest (155 s each). The acquisition pool, hop
sequencer, FFT and equalizer hold ``'x`` constants or reads past the end of an array, so they are
checked with ``dont_care``. The equalizer now reads its factor and coefficient tables and the
combiner's buffer through bounded indices, but the reference that synthesis writes for it still
names an x index in both builds and an x memory read in the diversity build, so it stays on
``dont_care``. The scheduler's granted link selects its counts from the build's own
links, so its reference has no x and it is checked with ``free``. The sample buffer's 32 macros are
compared at their pins. As a probe, we turned the output buffer of ``sched_trk_job[0]`` in a copy
of the routed diversity scheduler into an inverter, and the check reported it not equivalent after
294 s. An earlier probe of the same kind, on a netlist checked with ``dont_care``, had no verdict
after 8 minutes, and such a run fails at its time limit, since only a proof passes. On the routed
single-build FFT of release 1.1, which is checked with ``dont_care``, the same probe on the output
buffer of ``fft_data_valid`` was reported not equivalent after 72 s.

Warm guard of the sync search
-----------------------------

The warm guard (acquisition section, Sidelobes) adds a sign test of each window's cross term to
the peak stage of ``blx_acq_peak``, and the hop-set quality side adds the floor level to each
engine's grant and the quiet bit to its result. ``make synth-units SYN_UNIT_FILTER=acq`` gave the
figures below, the single build on the RTL with the guard alone and the diversity build on the
merged RTL with the quiet bit as well. Both layouts reached GDS with every net routed and no DRC
violation, and both routed netlists were proved equal to their RTL (``make equiv``, 153 s and
311 s). The single-build layout has not been run again with the quiet bit.

.. list-table::
   :header-rows: 1

   * - Unit (build)
     - Cells
     - Registers
     - Area (um2)
     - Netlist slack (ps)
     - WC setup, hold (ps)
     - BC setup, hold (ps)
   * - ``blx_acq_pool`` (single)
     - 121,184
     - 27,347
     - 18,532
     - +216.8
     - +332.3, +86.6
     - +419.8, +20.9
   * - ``blx_acq_pool`` (diversity)
     - 175,928
     - 37,796
     - 26,655
     - +210.3
     - +294.1, +70.2
     - +413.0, +17.8

Hop-set blacklisting
--------------------

Measured by ``make synth-units SYN_UNIT_FILTER="hop regs" JOBS=2`` in a work tree on the merged
hop-set RTL: the quality table and its registers in the register file, the active set, the arm
and the start set in the hop sequencer, and each hop's quality slot loaded with the hop
sequencer's active set. The four runs took 2 minutes 41 seconds.

.. list-table::
   :header-rows: 1

   * - Unit (build)
     - Cells
     - Registers
     - Area (um2)
     - Netlist slack (ps)
     - Estimate slack (ps)
     - Failing endpoints
   * - ``blx_hop_seq`` (single)
     - 83,013
     - 17,077
     - 12,672
     - -109.8
     - +52
     - 132
   * - ``blx_hop_seq`` (diversity)
     - 55,902
     - 10,301
     - 8,110
     - +111.7
     - +36
     - 0
   * - ``blx_regfile`` (single)
     - 146,379
     - 34,496
     - 26,402
     - +104.9
     - +86
     - 0
   * - ``blx_regfile`` (diversity)
     - 81,461
     - 18,686
     - 15,612
     - +247.4
     - +75
     - 0

The single hop sequencer misses on two paths that start at ports under the unit constraints'
input budget. Most of the listed endpoints are the active set and its size in
``blx_hop_set_ctrl`` (``active_q`` and ``active_size_q`` from ``regs_hop_start_set``, -87.7 ps),
where a start counts the 40 bits of its start set, compares the count with the floor of 20 and
selects all 40 in the same cycle. The worst is the drift register of ``blx_hop_link``
(``drift_q`` from ``regs_hop_cmd``, -109.8 ps). A run of the set half before the merge, on the
same hop sequencer RTL, missed by 66.0 ps on 8 endpoints, and its register file by 64.7 ps. We
have not found why the hop figure moved, since only the hop-set package grew in the merge. In
the whole design both inputs come from registers of the register file.

Neither path has been mended. Registering the start inside ``blx_hop_set_ctrl`` would load the
start set one cycle later, after the apply strobe at which the quality side takes the set of the
start's first hop, and ACTIVE_SET would show the start set a cycle later than the register map
gives, so that change was not made. Counting the start set in the register file when START_SET is
written would keep the timing, and has not been tried.

Stages cut for margin
---------------------

Every unit but the ingest and the sample buffer changed when the stages were cut for margin (Whole
design, above), and the fourteen unit runs were made again on commit 853eb80: synthesized alone
with ``make synth-units`` and ``SYN_UNIT_FILTER`` set to the unit, laid out with ``make pnr
JOBS=2`` as full runs from these netlists, four or five runs side by side, and proved with ``make
equiv``. The netlists of the scheduler, hop sequencer, acquisition pool, FFT and demapper were
built on an earlier commit of the same work and built again on 853eb80, byte for byte the same.
The unit constraints give every port 40 percent of the period, so the worst endpoint of a unit run
often starts at a port.

.. list-table::
   :header-rows: 1

   * - Unit (build)
     - Cells
     - Registers
     - Area (um2)
     - Netlist slack (ps)
     - Estimate slack (ps)
     - Failing endpoints
   * - ``blx_scheduler`` (single)
     - 65,667
     - 16,198
     - 11,303
     - +256.0
     - +200
     - 0
   * - ``blx_scheduler`` (diversity)
     - 40,712
     - 10,319
     - 7,121
     - +48.1
     - +147
     - 0
   * - ``blx_hop_seq`` (single)
     - 86,185
     - 17,699
     - 13,229
     - -64.1
     - +8
     - 12
   * - ``blx_hop_seq`` (diversity)
     - 59,356
     - 10,654
     - 8,619
     - +84.1
     - +8
     - 0
   * - ``blx_acq_pool`` (single)
     - 135,591
     - 29,921
     - 20,361
     - +454.0
     - +151
     - 0
   * - ``blx_acq_pool`` (diversity)
     - 196,503
     - 41,500
     - 29,252
     - +426.4
     - +120
     - 0
   * - ``blx_tracking``
     - 61,436
     - 14,810
     - 9,832
     - +44.0
     - +180
     - 0
   * - ``blx_fft`` (single)
     - 20,266
     - 3,960
     - 3,091
     - +69.2
     - +181
     - 0
   * - ``blx_fft`` (diversity)
     - 21,119
     - 4,126
     - 3,200
     - +85.0
     - +217
     - 0
   * - ``blx_equalizer`` (single)
     - 199,673
     - 37,161
     - 30,086
     - +406.9
     - +186
     - 0
   * - ``blx_equalizer`` (diversity)
     - 226,064
     - 49,250
     - 36,102
     - +347.1
     - +213
     - 0
   * - ``blx_demapper``
     - 11,322
     - 1,917
     - 2,034
     - +373.2
     - +324
     - 0
   * - ``blx_regfile`` (single)
     - 171,527
     - 41,052
     - 30,739
     - +238.6
     - +46
     - 0
   * - ``blx_regfile`` (diversity)
     - 94,093
     - 22,074
     - 17,847
     - +220.5
     - +76
     - 0

The single hop sequencer misses in its unit netlist on 12 endpoints that start at ports under the
40 percent input budget: the drift registers of links 20 and 29 from ``init_busy`` and the command
port (-64.1 ps), where the start command fans out to hundreds of loads in each link. In the whole
design those inputs come from registers of the register file, and the unit's layout meets at both
corners.

The layouts gave these recovery and removal slacks (ps), which the setup and hold figures of the
layout table include:

.. list-table::
   :header-rows: 1

   * - Unit (build)
     - WC recovery
     - WC removal
     - BC recovery
     - BC removal
   * - ``blx_scheduler`` (single)
     - 534.7
     - 255.9
     - 1,056.2
     - 95.0
   * - ``blx_scheduler`` (diversity)
     - 501.0
     - 180.6
     - 1,037.8
     - 61.3
   * - ``blx_hop_seq`` (single)
     - 549.9
     - 237.6
     - 1,058.2
     - 87.0
   * - ``blx_hop_seq`` (diversity)
     - 712.4
     - 213.7
     - 1,130.6
     - 77.3
   * - ``blx_acq_pool`` (single)
     - 827.2
     - 307.8
     - 1,192.9
     - 114.3
   * - ``blx_acq_pool`` (diversity)
     - 481.6
     - 312.8
     - 1,030.5
     - 117.8
   * - ``blx_tracking``
     - 551.4
     - 283.0
     - 1,069.2
     - 105.9
   * - ``blx_fft`` (single)
     - 1,149.4
     - 165.7
     - 1,349.8
     - 54.1
   * - ``blx_fft`` (diversity)
     - 1,152.7
     - 160.2
     - 1,345.8
     - 51.9
   * - ``blx_equalizer`` (single)
     - 517.3
     - 426.1
     - 1,051.9
     - 171.6
   * - ``blx_equalizer`` (diversity)
     - 384.4
     - 465.1
     - 978.7
     - 198.5
   * - ``blx_demapper``
     - 930.0
     - 185.9
     - 1,229.6
     - 70.1
   * - ``blx_regfile`` (single)
     - 447.3
     - 221.7
     - 1,024.2
     - 76.3
   * - ``blx_regfile`` (diversity)
     - 519.3
     - 243.6
     - 1,045.6
     - 83.4

Every layout reached GDS with all nets routed and no router DRC violation. The register file
runs keep their 100 ps setup margin in hold repair. There are no ECO or metal-change scripts,
since every run is a full layout of its netlist.

Netlist simulation
------------------

Measured by ``make gate``. Both tests run the synthesized netlist of the single build from ``make
synth-single`` in the simulator, with the cell models of the platform and no delays, so every
flip-flop and macro word starts at x.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Result
     - Wall time
   * - ``gate-xstart``
     - Reset from x: every sample, LLR and retune TVALID and TREADY, every AXI4-Lite ready and
       valid and ``irq`` must be known on every falling edge from the first one in reset on. The
       readies must rise at the 35th edge after release, and ID, GLOBAL_STATUS and a write and
       read of SCRATCH must give their values.
     - pass
     - 6 s
   * - ``gate-e2e``
     - One link over two hops at one sample every 64 cycles, scored by the top-level scoreboard
       against the reference model, every LLR packet bit for bit, with the reset port checker
       of the top-level tests bound to the netlist's ports.
     - pass: 21 of 21 packets, none differing from the reference model
     - 51 s

Both tests were run last on the single-build netlist of ``make synth`` in Whole design (commit
853eb80, 733,301 cells) and passed: ``gate-xstart`` in 6 s and ``gate-e2e`` in 51 s, with 21 of
21 packets equal to the model, beside layouts and syntheses. Their benches give ``rst_n`` a
falling edge at time zero. ``make gate`` reads the netlist from ``build/gate`` whatever ``BUILD``
says, because the file lists in ``dv/gate`` name that path.

The netlist has no equalizer boundary, so ``gate-e2e`` runs with ``+EQ_TAP=0`` and the
equalized bins inside the block are not compared. Its LLR packets are. To check that
``gate-xstart`` can fail, we drove the netlist's ``s_axil_bvalid`` from x in a copy, and the test
failed on its first unknown cycle.
