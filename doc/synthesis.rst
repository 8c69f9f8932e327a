Synthesis and timing
====================

We synthesize the receiver at the slow corner of ASAP7 (RVT cells, SS, 0.63 V, 100 C) against
one clock of 2,604 ps (384 MHz) with 50 ps of uncertainty. Every data port of the top carries a
maximum delay of 40 percent of the period and a minimum delay of 20 ps, because the neighbours
register every port. The top's ``rst_n`` is the pad in front of the reset synchronizer and is a
false path.

The RAM wrappers are built with ``BLX_USE_MACROS``. An array goes to a macro when it holds more
than 4,096 bits, or when its depth is exactly that of a register-file macro and the macros are
smaller than the array in flops (specification, shared blocks, RAM wrappers). That gives 59
macros in each build:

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
   * - channel tracking RAM (equalizer)
     - 640 x 36 bits
     - five ``fakeregfile_128x64``
     - over 4,096 bits
   * - hop-set quality table (register file)
     - 1,280 x 32 bits
     - ten ``fakeregfile_128x64``
     - over 4,096 bits
   * - proposal snapshot (register file)
     - 32 x 32 bits
     - one ``fakeregfile_32x46``
     - depth of the macro, 82 um2 against about 550 um2 in flops
   * - output FIFO
     - 64 words, over 4,096 bits
     - two ``fakeregfile_64x64``
     - over 4,096 bits
   * - FFT output buffer
     - 64 x 36 bits
     - one ``fakeregfile_64x64``
     - depth of the macro, 229 um2 against about 1,240 um2 in flops

Every other array stays in flops. The macros take 14,364 um2 of each build, of which the sample
tiles take 8,806 um2. The sample buffer keeps its two-cycle read. The macro's read data comes
218 ps after the clock and goes through the 32-to-1 tile select of each client into the client's
output register within the cycle. Neither the tile select nor the FFT buffer's rounding after its
macro is among the slowest paths.

The commands, the file layout and the flow settings are described in Synthesis and layout, and the
tools that run each step in Tools. Every figure below but the three probes of the margin (Whole
design), which were built from the same RTL with the variables they name, comes from one run of
``make synth`` and then ``make pnr``, with no other options, on a clean checkout of commit 6612bfb
on eight cores, and names the make target that measured it. ``make synth`` took 348 s and ``make
pnr`` 3,658 s (the 19 layouts one after another in 2,641 s, then the proofs and the netlist tests).
The RTL, constraints and flow settings of that commit are those of this document's commit, where
only comments and the wrapping of the unit list's line differ. The flow is deterministic: earlier
runs of the same netlists, four layouts side by side, gave the same figures to the last digit.

Reading the slack
-----------------

Each synthesis run gives two setup slacks, and they answer different questions.

- The netlist slack times the synthesized netlist with ideal clocks and wire loads estimated from
  fan-out, before any buffering or sizing. It shows the logic depth of a path, and a negative
  value marks a stage that carries more than one wide operation.
- The estimate slack adds the repair that layout will do (buffers, sizing, port buffers and the
  clock tree). It is the better forecast of the routed result.

Whole design
------------

``make synth`` synthesizes both builds whole against the top constraints and fails if either
netlist has negative slack or a failing endpoint. We hold the whole design to that, because a
stage that misses there uses up margin that layout needs elsewhere. It then synthesizes every unit
on its own (Units, below).

The synthesis tool trades every picosecond of spare time for area, and any change of the text
draws its cells anew. A stage whose logic only just fits therefore comes out differently from run
to run. A wide sum after a select may be built as a ripple of full adders, or a select bit may
drive 50 to 90 loads through one small inverter, and a path that met in one run can miss in the
next. We therefore cut every stage with room to spare, and check the room with three probes
beside the plain run. Each probe builds the same RTL once more and times it against the same
constraints:

- ``make synth SYN_SEED=1`` and ``SYN_SEED=2`` draw the cells in other orders, as a change of the
  text elsewhere does.
- ``make synth SYN_BUILD_PERIOD=1000000`` builds for area alone, with no timing goal, so every
  sum is as small and slow as the tool makes it.

.. table:: Whole design (``make synth``, the probes with ``SYN_PATHS=3000``), slacks in ps

   ============================  =========  =======  =========  ==========  =======  ==========  =======
   Run                           Build        Cells  Registers  Area (um2)  Netlist  Estimate    Failing
   ============================  =========  =======  =========  ==========  =======  ==========  =======
   ``make synth``                single     733,873    157,639     127,844   +257.2  +49               0
   ``make synth``                diversity  687,223    148,969     119,678   +292.6  +3                0
   ``SYN_SEED=1``                single     734,286    157,639     127,858   +259.7  +31               0
   ``SYN_SEED=1``                diversity  686,210    148,969     119,696   +296.3  +54               0
   ``SYN_SEED=2``                single     733,925    157,639     127,824   +296.6  +38               0
   ``SYN_SEED=2``                diversity  685,965    148,969     119,638   +312.6  +30               0
   ``SYN_BUILD_PERIOD=1000000``  single     739,267    157,639     127,817   +280.3  not timed         0
   ``SYN_BUILD_PERIOD=1000000``  diversity  691,637    148,969     119,662   +276.7  not timed         0
   ============================  =========  =======  =========  ==========  =======  ==========  =======

Both builds meet with no failing endpoint in every run, and every endpoint of every run has at
least +257.2 ps. The closest paths are the decision unit's level product
(``u_equalizer.u_decision.inner_d3`` from ``test_d2``, +257.2 ps in the single build's plain run
and +280.3 ps in the area-only one), the bin path's CSI product
(``u_equalizer.u_chan_est.u_bin_path.csi_re_mid_p1``, +259.7 ps with ``SYN_SEED=1``), the CP
correlator's CORDIC product in tracking (``u_tracking.u_cp_corr.u_cordic.product_low_q``,
+276.7 ps in the area-only diversity build), the demapper's error energy
(``u_demapper.u_llr.energy``, +288.3 ps and up) and, in the diversity build, the combiner's MMSE
term (``u_equalizer.g_diversity.u_combiner.comb_mmse_term``, +292.6 ps and up).
The area-only build has no timing goal, so its estimate slack is left out. Each build holds the
59 macros of the table above.

The stages are cut as follows. Every cut is exact in value and in cycle, adds no cycle at a port,
and is checked by the unit benches and top-level tests. Where a register copy was added, the
unit's checker asserts that it equals its original.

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
       breaks ties by whether the pointer has passed each link. ``ingest_count``,
       ``init_busy`` and ``hop_sched_event`` are registered on entry, so every bit of those
       ports reaches one register by a short path and the wide comparisons start at a register.
   * - hop sequencer
     - The position less the hop's offset has its own register, so the data close and the late
       apply bound compare a flop with constants, and the slot length keeps flags for its two
       lengths. The count difference to the slot base is split in three parts, each formed for
       both borrows. The event port and the set select keep their rotation as a mask. The tick
       stage registers one strobe per stream, and each link forms its next positions, later
       stream and skew verdict for both outcomes of the tick from its registers, so the tick
       only picks among finished values. Each link decodes its own command from the ports, and
       the start set's count, generator state and first frequency are formed once per group of
       eight links.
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
       ahead. The read check against the ingest's count forms its sum in carry-save form and
       takes the carry into the sign bit from a comparison tree over 4-bit groups.
   * - equalizer
     - Wide products are formed in parts of about 9 by 9 bits (the bin path's interpolation,
       weight, signal and CSI products, the capture's squares, the turn, the step's agreement,
       the decision's squares and limit, the MMSE's signal product, and tracking's implied,
       angle and window-move products), and each low half's carry joins in the next stage that
       already exists. The pilot turn keeps the step or its complement and forms each turned
       component in four parts. The noise mean and the CPE sums are added in halves over two
       stages, and the CPE accumulators are loaded a cycle before their first pilot. The
       reciprocal's two multiplies are eight small products each, and the phasor starts its
       products as the reciprocal arrives.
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

After the whole design, ``make synth`` synthesizes every unit on its own against the unit
constraints, once per build for each unit that takes ``NUM_ANTENNAS``. The unit runs are the ten
units below the top, the reset synchronizer ``blx_reset_sync`` and ``blx_rx_ctrl``, which holds
the context clear and the reset gate of the eight handshake outputs. Together they hold every
cell of both builds, in 19 runs. ``blx_tracking`` has no antenna parameter and builds the same
netlist in both builds, and both of its runs are kept because layout takes every run.

The unit constraints give every input and output of a unit the top's budgets, a maximum delay of
40 percent of the period (1,042 ps) and a minimum of 20 ps. Most unit ports are driven straight
from a register of the neighbouring unit, so a path that enters or leaves a unit is timed more
harshly than it is in the whole design. A unit's netlist slack is reported, and its layout
decides.

.. table:: Unit synthesis (``make synth``), slacks in ps

   ==========================  ===================  ========  =========  ==========  =======  ========  =======
   Run                         Top                     Cells  Registers  Area (um2)  Netlist  Estimate  Failing
   ==========================  ===================  ========  =========  ==========  =======  ========  =======
   ``unit-ingest-single``      ``blx_ingest``          4,017      1,117         678   +329.0      +312        0
   ``unit-sample_buf-single``  ``blx_sample_buf``      6,550        300       9,679  +1035.1     +1072        0
   ``unit-hop-single``         ``blx_hop_seq``        87,875     17,731      13,404   +118.4       +20        0
   ``unit-hop-diversity``      ``blx_hop_seq``        59,980     10,670       8,684   +168.8        +2        0
   ``unit-sched-single``       ``blx_scheduler``      65,667     16,198      11,303   +256.0      +200        0
   ``unit-sched-diversity``    ``blx_scheduler``      40,712     10,319       7,121    +48.1      +147        0
   ``unit-acq-single``         ``blx_acq_pool``      135,591     29,921      20,361   +454.0      +151        0
   ``unit-acq-diversity``      ``blx_acq_pool``      196,503     41,500      29,252   +426.4      +120        0
   ``unit-track-single``       ``blx_tracking``       61,436     14,810       9,832    +44.0      +180        0
   ``unit-track-diversity``    ``blx_tracking``       61,436     14,810       9,832    +44.0      +180        0
   ``unit-fft-single``         ``blx_fft``            20,266      3,960       3,091    +69.2      +181        0
   ``unit-fft-diversity``      ``blx_fft``            21,119      4,126       3,200    +85.0      +217        0
   ``unit-eq-single``          ``blx_equalizer``     199,673     37,161      30,086   +406.9      +186        0
   ``unit-eq-diversity``       ``blx_equalizer``     226,064     49,250      36,102   +347.1      +213        0
   ``unit-out-single``         ``blx_demapper``       11,322      1,917       2,034   +373.2      +324        0
   ``unit-regs-single``        ``blx_regfile``       171,527     41,052      30,739   +238.6       +46        0
   ``unit-regs-diversity``     ``blx_regfile``        94,093     22,074      17,847   +220.5       +76        0
   ``unit-rsync-single``       ``blx_reset_sync``          5          2         0.9  +1420.3     +1323        0
   ``unit-ctrl-single``        ``blx_rx_ctrl``            33          7         4.8   +447.0      +331        0
   ==========================  ===================  ========  =========  ==========  =======  ========  =======

Every unit meets in its own netlist. The worst path of every run but the equalizer and the
demapper starts or ends at a port and carries a 40 percent port budget. In the hop sequencer that is the
command port (``regs_hop_cmd``) into a link's current hop record in the single build and the
start set (``regs_hop_start_set``) into a link's active set in the diversity build. In the whole
design both come from registers of the register file.

Layout
------

The whole design has over 700,000 cells and is not laid out. The requirements allow a design past
40,000 cells to be laid out unit by unit, and that is what ``make pnr`` does. It lays out each of
the 19 unit runs whole and at full size, from one flow configuration and the unit constraints,
then proves each routed netlist equal to its RTL (Equivalence) and runs the two netlist tests
(Netlist simulation), and fails unless all of them pass. Every layout runs to its end even when
an earlier one fails. We work unit by unit for three reasons:

- A unit that changes can be laid out again on its own, and the runs fit the shared machine.
  One after another on eight cores the 19 layouts take 44 minutes, and with four runs side by
  side and two cores each (``make -j4 pnr JOBS=2``) about half an hour.
- The units are cut where the RTL registers most signals on at least one side, so the paths that
  a unit run cannot see are short.
- The unit constraints are stricter than the whole design at every port.

Every run uses the same settings, so a setting that one unit needs is carried by all of them. The
register file's setup margin in hold repair and the reset synchronizer's fixed core are the two
exceptions (below).

A layout passes when the flow reaches GDS with every signal net routed, the router's last
iteration reports no DRC violation, the timer finds no constraint fault, and setup, hold, recovery
and removal slack are all zero or above at the slow (WC) and the fast (BC) corner. A constraint
fault is a port without its minimum or its maximum delay, a register clock pin without a clock, or
a combinational loop, counted from the timer's setup check. A missing minimum delay would only
drop that port's hold paths from the hold slack, which is why the faults are counted.

Hold repair after the clock tree
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit constraints give every input a minimum delay of 20 ps from the ideal clock edge, while
the unit's own registers sit behind a clock tree of up to about 350 ps at the slow corner. Every
short input path therefore needs hold buffers that the whole design would not need, and a unit
with many input bits (the scheduler has over 10,000) needs more than the flow's buffer cap of 20
percent allows. Hold is repaired with a 30 ps margin at both corners, and once more after the
clock tree with the same margin, a cap of 100 percent and the library's hold buffers (``HB1xp67`` to
``HB4xp67``), which the platform otherwise keeps out. ``HB4xp67`` gives nearly three times the
delay of ``BUFx2`` in little more area. On a unit whose hold is already met the second pass
changes nothing. The constraints are not loosened for this, because in the whole design the
launching register of a unit input sits behind the same tree and most of these buffers would not
be needed there.

Hold repair may spend setup slack down to the setup margin, which is 0 for every unit but the
register file. There, repair aims for 100 ps of setup slack, and hold repair keeps that much
wherever it pads. Its interrupt status flops take a port path with the 20 ps minimum and a port
path with the 40 percent budget into one D pin (``status_q`` of a link, from ``hop_stats_events``
and from ``s_axil_awaddr`` through the acknowledge decode). The hold buffers for the short path
land on the long one too, and without the margin they leave it a setup miss of about 70 ps after
detailed routing.

Macros and the reset synchronizer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Macros are placed by the macro placer with a halo of 2 um, which every unit shares. The sample
buffer is laid out whole with its 32 ``fakeregfile_128x64`` macros, and it needs M5 kept off
the column of macro pins. The macro's abstract has all of its signal pins on one edge in M4,
0.024 um squares every 0.144 um, and M4 supply rails 0.096 um wide every 0.384 um that start
0.024 um inside that edge. A wire of the rails' width needs 0.072 um of space on M4, and five
pins in every eight lie closer than that to a rail, two of them in line with it. Any metal that
reaches past such a pin is a violation. Left to itself, the router drops vias from M5 straight
onto the pins, whose M4 pads then stick out towards the rails and whose M5 pads touch those of
the next pin, and the sample buffer ends with over 2,000 violations around the pin columns.

Before global routing, the flow therefore places an M5 routing blockage over the pin column of
each ``fakeregfile_128x64``, 0.1 um beyond the pins on every side. The router then reaches each
pin along M4 from outside the macro. The blockages are left out of the final DEF and draw nothing
in the GDS, and no other macro is touched. The blockage covers every
``fakeregfile_128x64`` of a run, so it also serves the equalizer's tracking RAM and the register
file's quality table.

The reset synchronizer's two flops would fill a core of about 1 um, narrower than one 5.4 um
pitch of the M5 and M6 supply straps, and the power grid cannot be built there. That run takes a
fixed core of 10 um square with the same 2 um margin (``DIE_AREA`` and ``CORE_AREA`` in place of
the utilization).

Results
~~~~~~~

Measured by ``make pnr``. Slacks are in ps after extraction, over all paths with ports included.
Every run routed every signal net and left no router DRC violation, and the constraint-fault
check of every run is part of ``make pnr``. The time is the wall time of each run in ``make pnr``,
where the runs go one after another with eight cores each.

.. table:: Unit layouts (``make pnr``), slacks in ps

   ==========================  ======  ========  =======  ========  =======  =======
   Run                         Result  WC setup  WC hold  BC setup  BC hold  Time (s)
   ==========================  ======  ========  =======  ========  =======  =======
   ``unit-ingest-single``      pass        39.2     85.0     273.4     28.3       44
   ``unit-sample_buf-single``  pass       165.3     92.2     879.7     33.9       79
   ``unit-hop-single``         pass        56.9     97.0     844.9     24.3      179
   ``unit-hop-diversity``      pass        96.0    103.7     862.7     22.7      127
   ``unit-sched-single``       pass        28.8     99.6     838.2     26.8      262
   ``unit-sched-diversity``    pass        45.8    105.5     846.3     25.4      176
   ``unit-acq-single``         pass       286.6     87.0     395.9     18.3      153
   ``unit-acq-diversity``      pass       302.1     95.9     402.4     17.8      197
   ``unit-track-single``       pass       122.7     97.9     863.3     25.3      110
   ``unit-track-diversity``    pass       122.7     97.9     863.3     25.3      105
   ``unit-fft-single``         pass       110.9     74.6     417.4     26.5       63
   ``unit-fft-diversity``      pass       122.9     77.0     417.2     25.9       61
   ``unit-eq-single``          pass       366.4     48.9    1005.6     22.4      213
   ``unit-eq-diversity``       pass       308.3     47.3     966.7     16.4      232
   ``unit-out-single``         pass       350.9     57.4     414.5     24.5       62
   ``unit-regs-single``        pass       109.9     91.7     369.3     22.5      324
   ``unit-regs-diversity``     pass       163.4     82.3     383.6     21.7      183
   ``unit-rsync-single``       pass      1363.7     97.4    1437.5     31.7       36
   ``unit-ctrl-single``        pass       345.0     69.8     411.7     30.0       35
   ==========================  ======  ========  =======  ========  =======  =======

Every run passes. The smallest setup slacks (the scheduler, the ingest and the single hop
sequencer) are on port paths that carry the 40 percent budget at one or both ends. The worst
register-to-register setup slack of any run is +292.7 ps at the slow corner (single hop
sequencer).
The ingest's worst path runs from ``rst_n`` through the reset's hold buffers to
``s_axis_sample_tready``, which the reset level holds low. In the whole design that path starts at
the synchronizer's flop.

Reset release
~~~~~~~~~~~~~

Inside the block every unit's ``rst_n`` is the synchronized reset, which the synchronizer releases
on a clock edge. The unit constraints therefore give ``rst_n`` the input delays of every other
port (1,042 ps late, 20 ps early) and no exception, and each unit run checks recovery (late) and
removal (early) at every asynchronous clear it reaches, at both corners. The timer files these
checks under the path group ``asynchronous``, so the setup and hold figures above include them,
and the sign-off report also gives them on their own with the number of pins checked.

The removal check acts like the hold check of any other input. The 20 ps minimum delay would bring
the release to the clears long before the clock tree does, so hold repair pads the reset net until
the release comes after the removal time. In the single equalizer, for example, the earliest
release at the slow corner reaches ``u_chan_est.u_step.step_store[28][20]`` after 875 ps, through
25 buffers of which hold repair put in 23, against a removal limit of 449 ps behind a clock tree
of 349 ps (+426.1 ps). Each cleared flop of ASAP7 (``DFFASRHQNx1``) also has a set pin, which is
tied off and has no check. Only part of each unit's registers is cleared, because the data paths
have no reset.

.. table:: Reset release of the unit layouts (``make pnr``), slacks in ps

   ==========================  =============  ===========  ==========  ===========  ==========
   Run                         Cleared flops  WC recovery  WC removal  BC recovery  BC removal
   ==========================  =============  ===========  ==========  ===========  ==========
   ``unit-ingest-single``              1,027       1013.1       111.3       1262.1        34.9
   ``unit-sample_buf-single``             10       1256.3       166.0       1397.8        55.1
   ``unit-hop-single``                15,823        163.0       321.8        866.2       122.3
   ``unit-hop-diversity``              9,471        572.1       198.2       1069.2        73.2
   ``unit-sched-single``              16,198        534.7       255.9       1056.2        95.0
   ``unit-sched-diversity``           10,319        501.0       180.6       1037.8        61.3
   ``unit-acq-single``                   273        827.2       307.8       1192.9       114.3
   ``unit-acq-diversity``                263        481.6       312.8       1030.5       117.8
   ``unit-track-single``               9,641        551.4       283.0       1069.2       105.9
   ``unit-track-diversity``            9,641        551.4       283.0       1069.2       105.9
   ``unit-fft-single``                   199       1149.4       165.7       1349.8        54.1
   ``unit-fft-diversity``                205       1152.7       160.2       1345.8        51.9
   ``unit-eq-single``                  4,460        517.3       426.1       1051.9       171.6
   ``unit-eq-diversity``               2,485        384.4       465.1        978.7       198.5
   ``unit-out-single``                   103        930.0       185.9       1229.6        70.1
   ``unit-regs-single``               38,642        447.3       221.7       1024.2        76.3
   ``unit-regs-diversity``            19,681        519.3       243.6       1045.6        83.4
   ``unit-rsync-single``                   2       1363.7        97.4       1437.5        31.7
   ``unit-ctrl-single``                    7       1337.6        96.9       1424.3        32.4
   ==========================  =============  ===========  ==========  ===========  ==========

The top constraints keep their false path on the ``rst_n`` pad, which reaches only the
synchronizer's two flops.

What the unit runs cannot show
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A unit run sees its own wiring and clock tree only. The wiring and clock skew between units, and
the release of the synchronized reset from the synchronizer's flop to the clears of the whole
block (81,592 flops in the single build's netlist of ``make synth`` and 47,391 in the diversity
build's), would be timed only by a layout of the whole design. Every layout here is a full run from its netlist, and the tree
holds no ECO or metal-change script.

Equivalence
-----------

Measured by ``make pnr``, which runs the check after the layouts (``make equiv`` runs it alone).
Each routed netlist, with its clock tree, hold buffers and repairs, is proved equal to a reference
that unit synthesis writes from the RTL, with the synthesis stages as hints. The proof does not
pair registers one to one. It shows that the netlist acts at its outputs as the reference does,
from whatever power-up state of the reference serves, and the proof's certificate is checked by a
separate checker. It gives no clock-crossing sign-off, which a block of one clock does not need,
and it takes the reference's register controls as given rather than checking their form. Only a
proof passes. A difference, a check without a verdict or one that runs out of time fails.

The reset synchronizer is a unit of its own for this check. Inside a netlist, the checker cannot
pair a register that clears other registers of the same netlist with its register in the RTL, and
it then gives no verdict. On its own, the synchronizer's output is a port.

Where the reference holds an x, that x may take any value in the proof, and the last column says
so. This covers an ``'x`` constant, an index past the end of an array, a memory read that can miss
the array, and the unused pad bits of a macro's read data. The acquisition pool and the hop
sequencer hold ``'x`` constants, and the FFT an ``'x`` constant and an x index. The equalizer and
the register file read through bounded indices, but the reference still names an x index in both
and the pad bits of the tracking RAM and the quality table, and in the diversity equalizer an x
memory read. The other references have no x, so their proof is strict.

.. table:: Equivalence of the routed netlists (``make pnr``)

   ==========================  ======  =======  ===========
   Run                         Result  Seconds  x of the RTL
   ==========================  ======  =======  ===========
   ``unit-ingest-single``      pass          3  none
   ``unit-sample_buf-single``  pass          4  none
   ``unit-hop-single``         pass         36  any value
   ``unit-hop-diversity``      pass         21  any value
   ``unit-sched-single``       pass         41  none
   ``unit-sched-diversity``    pass         50  none
   ``unit-acq-single``         pass         71  any value
   ``unit-acq-diversity``      pass        115  any value
   ``unit-track-single``       pass         32  none
   ``unit-track-diversity``    pass         33  none
   ``unit-fft-single``         pass         19  any value
   ``unit-fft-diversity``      pass         27  any value
   ``unit-eq-single``          pass        116  any value
   ``unit-eq-diversity``       pass        135  any value
   ``unit-out-single``         pass         13  none
   ``unit-regs-single``        pass         60  any value
   ``unit-regs-diversity``     pass         38  any value
   ``unit-rsync-single``       pass          2  none
   ``unit-ctrl-single``        pass          0  none
   ==========================  ======  =======  ===========

Every routed netlist is equal to its RTL. The sample buffer's 32 macros are compared at their
pins.

Netlist simulation
------------------

Measured by ``make pnr``, which runs both tests last (``make gate`` runs them alone). Both run the
single build's netlist of ``make synth`` in the simulator, with the cell models of the platform
and no delays, so every flip-flop and macro word starts at x. The benches drive ``rst_n`` low
100 ps after time zero, so its fall is a real edge.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Result
     - Wall time
   * - ``gate-xstart``
     - Reset from x. Every sample, LLR and retune TVALID and TREADY, every AXI4-Lite ready and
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
     - 189 s

The netlist has no equalizer boundary, so ``gate-e2e`` runs with ``+EQ_TAP=0`` and the equalized
bins inside the block are not compared. Its LLR packets are. ``make gate`` reads the netlist from
``build/gate`` whatever ``BUILD`` says, because the file lists of the netlist tests name that
path.
