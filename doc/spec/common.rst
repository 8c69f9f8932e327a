Shared blocks
=============

The blocks in ``rtl/common`` are used by several units: two RAM wrappers, a FIFO, a rotating-priority
arbiter, a CORDIC vectoring pipeline, the reset synchronizer and the context clear that follows
reset. Each has a checker module bound to it from ``blx_common_bind.sv``, and two protocol checkers
are provided for binding at the top. All blocks run on the rising edge of ``clk``. Where a block has
``rst_n``, it is the active-low asynchronous reset, and every control flop is reset by it.

RAM wrappers
------------

``blx_ram_1r1w`` has one write port and one read port. ``blx_ram_1rw`` has one port shared by reads
and writes. Neither has a reset, so the contents are unknown until written.

.. list-table:: ``blx_ram_1r1w #(DEPTH, WIDTH)``
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``wr_en``, ``wr_addr``, ``wr_data``
     - 1, ``$clog2(DEPTH)``, ``WIDTH``
     - write ``wr_data`` at ``wr_addr`` on this edge
   * - ``rd_en``, ``rd_addr``
     - 1, ``$clog2(DEPTH)``
     - read ``rd_addr`` on this edge
   * - ``rd_data``
     - ``WIDTH``
     - the word read, from the cycle after ``rd_en``

.. list-table:: ``blx_ram_1rw #(DEPTH, WIDTH)``
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``en``
     - 1
     - access on this edge
   * - ``wr_en``
     - 1
     - the access is a write, otherwise a read
   * - ``addr``, ``wr_data``
     - ``$clog2(DEPTH)``, ``WIDTH``
     - address and write data
   * - ``rd_data``
     - ``WIDTH``
     - the word read, from the cycle after the read

Read data is registered. A read requested in cycle t shows its word on ``rd_data`` in cycle t+1,
and ``rd_data`` holds that word until the next read. In ``blx_ram_1rw`` a write does not change
``rd_data``. In ``blx_ram_1r1w`` a read of the address being written in the same cycle returns the
old word, and the new word can be read from the next cycle on. Callers register ``rd_data`` before
any arithmetic on it, because on a macro the data arrives late in the cycle.

By default every array is built from flops. When the build defines ``BLX_USE_MACROS``, the wrappers
map an array to the ASAP7 platform's fake memories in two cases:

* The array holds more than 4,096 bits.
* In ``blx_ram_1r1w``, the depth is exactly that of a register-file macro (32, 64 or 128) and the
  macros take less area than the array would in flops. The wrapper counts 0.54 um2 per flop bit,
  which includes the write enable and the read select, against the macro's area in its Liberty.

For example, a sample tile of 128 x 24 bits (3,072 bits) would take about 1,660 um2 in flops and
takes one ``fakeregfile_128x64`` of 275 um2, so it goes to a macro. An array of 32 x 4 bits stays in
flops (about 69 um2 against 82 um2), and so does one of 100 x 13 bits, whose depth matches no macro.
The mapping sits in one generate branch of each wrapper. Wide words are split into columns of the
macro width, with the unused top bits written as zero, and deep arrays into banks selected by the
upper address bits, with the bank of the last read registered for the output multiplexer.

.. list-table:: Macro choice
   :header-rows: 1

   * - Wrapper
     - Depth
     - Macro
   * - ``blx_ram_1r1w``
     - up to 32
     - ``fakeregfile_32x46``
   * - ``blx_ram_1r1w``
     - 33 to 64
     - ``fakeregfile_64x64``
   * - ``blx_ram_1r1w``
     - more than 64
     - ``fakeregfile_128x64``, in banks of 128
   * - ``blx_ram_1rw``
     - up to 128
     - ``fakeram7_128x64``
   * - ``blx_ram_1rw``
     - 129 to 256
     - ``fakeram7_256x32``
   * - ``blx_ram_1rw``
     - more than 256
     - ``fakeram7_2048x39``, in banks of 2,048

The simulation models of these macros are our own. They are in ``rtl/common/models`` and are never
given to synthesis. Their file list ``models.f`` also defines ``BLX_USE_MACROS``, so a simulation
that reads the models builds every wrapper as synthesis does. The top-level tests, the sample buffer
and RAM wrapper unit tests and the ingest proof read them, and the elaboration check reads them as
trusted models of the macros.

The models follow the wrappers' read timing. A read of a ``fakeregfile`` model at the address being
written in the same cycle returns the old word, and the write mask is honoured bit by bit. The
platform describes its macros only by their timing and pins, so this collision rule is our
assumption about the macro and not a property of it. A design must not depend on it where the array
is on a macro. The sample buffer does not: readers are kept off the words being written (the
scheduler's intactness check, and the window watch of the acquisition engines and the FFT feed),
and its checker asserts that no client reads a word in the cycle the
ingest writes it.

Synchronous FIFO
----------------

``blx_sync_fifo #(DEPTH, WIDTH)`` is a first-word-fall-through FIFO in flops with valid and ready on
both sides. A word is pushed when ``in_valid`` and ``in_ready`` are both high, and popped when
``out_valid`` and ``out_ready`` are both high.

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``in_valid``, ``in_ready``, ``in_data``
     - write side
   * - ``out_valid``, ``out_ready``, ``out_data``
     - read side, ``out_data`` is the oldest word while ``out_valid`` is high
   * - ``count``
     - words held, ``$clog2(DEPTH+1)`` bits

``in_ready`` is high exactly when ``count`` is below ``DEPTH``, and ``out_valid`` exactly when
``count`` is above zero. A full FIFO refuses a push even in a cycle in which it is popped. This keeps
``out_ready`` out of the ``in_ready`` path. A word pushed in cycle t can be popped from cycle t+1 on.
Reset empties the FIFO. Note that ``in_ready`` is high during reset, so a caller that must not accept
input in reset gates its own ready.

Rotating-priority arbiter
-------------------------

``blx_rr_arbiter #(N)`` grants one of ``N`` requesters in the same cycle as the request. The grant
goes to the first requester at or above a pointer, counting upwards and wrapping from ``N - 1`` to 0.
``grant`` is one-hot, ``grant_index`` is its index, and ``grant_valid`` is high when any request is.
When ``grant_accept`` is high in a cycle with a grant, the pointer moves to one above the granted
index on the next edge. Reset sets the pointer to 0.

For example, with ``N = 4``, the pointer at 2 and requests from 0 and 3, requester 3 is granted. If
the grant is accepted, the pointer moves to 0 and requester 0 is granted next.

A requester that holds its request is granted before ``N - 1`` other grants have been accepted. The
checker counts, per requester, the grants accepted by others while it waits and asserts this bound.

CORDIC vectoring
----------------

``blx_cordic_vec #(IN_W = 18, ANGLE_W = 16, STAGES = 14)`` returns the magnitude and angle of the
vector (``in_x``, ``in_y``). It takes one input per cycle and never stalls. ``out_valid`` is
``in_valid`` delayed by exactly ``LATENCY = STAGES + 3`` cycles, which is 17 cycles for the default
parameters.

.. list-table::
   :header-rows: 1

   * - Port
     - Format
   * - ``in_x``, ``in_y``
     - signed, ``IN_W`` bits
   * - ``out_mag``
     - unsigned, ``IN_W + 1`` bits, same scale as the inputs
   * - ``out_angle``
     - signed, ``ANGLE_W`` bits, in units of 2π/2\ :sup:`ANGLE_W`, covering the full circle

The arithmetic below is exact, and a reference model that follows it matches the hardware bit for
bit. Here ``>>`` is an arithmetic right shift (rounding towards minus infinity), ``G = 4`` guard bits
are kept on x and y, ``H = 4`` guard bits on the angle, and ``Z = ANGLE_W + H``. The angle
accumulator wraps modulo 2\ :sup:`Z`.

1. Pre-rotation by a quarter turn into the right half plane, where ``Q = 2^(Z-2)``:

   * ``in_x >= 0``: x = ``in_x``, y = ``in_y``, z = 0
   * ``in_x < 0`` and ``in_y >= 0``: x = ``in_y``, y = ``-in_x``, z = Q
   * ``in_x < 0`` and ``in_y < 0``: x = ``-in_y``, y = ``in_x``, z = -Q

   Then x and y are multiplied by 2\ :sup:`G`.

2. Iterations i = 0 to ``STAGES - 1``, one per pipeline stage:

   * if y < 0: x' = x - (y >> i), y' = y + (x >> i), z' = z - a(i)
   * otherwise: x' = x + (y >> i), y' = y - (x >> i), z' = z + a(i)

   The table entry is T(i) = round(atan(2\ :sup:`-i`) / 2π × 2\ :sup:`32`), and the step used is
   a(i) = (T(i) + 2\ :sup:`31-Z`) >> (32 - Z). For example, T(0) = 0x20000000 and, with Z = 20,
   a(0) = 0x20000.

3. Gain compensation with C = round(2\ :sup:`18` / K), where K is the product of
   sqrt(1 + 2\ :sup:`-2i`) over i = 0 to ``STAGES - 1`` (C = 159188 for 14 stages):
   ``out_mag`` = (x × C + 2\ :sup:`21`) >> 22.

4. Angle rounding: ``out_angle`` = (z + 2\ :sup:`H-1`) >> H, keeping the low ``ANGLE_W`` bits.

``scripts/gen_cordic_table.py`` writes T(i) and C for 1 to 32 stages into
``rtl/common/blx_cordic_table.svh``. The internal x and y are ``IN_W + 6`` bits wide, so no input
overflows, including -2\ :sup:`IN_W-1` on both axes. The vector (0, 0) has no angle. The hardware
returns magnitude 0 and, with the defaults, angle 18182, which is the sum of all steps. The angle of
a very short vector is coarse, because the iterations run out of bits. For example, (-1, 0) gives
-32272 where half a turn is -32768.

Over 20,000 vectors of the unit test, the defaults stayed within 2.4 LSB of the exact angle (for
magnitudes above 1,000) and within one LSB of the exact magnitude.

The adds of an iteration take the direction from register copies of the sign of y, written beside
y: one for the x add, one for the angle and two for the y add (its low six bits and the rest). No
single bit then selects all three adds of a stage, and the arithmetic above is unchanged. The
checker asserts that every copy equals the sign of its stage's y in each cycle in which that stage
holds a valid vector.

Reset synchronizer and context clear
------------------------------------

``blx_reset_sync`` asserts ``rst_sync_n`` as soon as ``rst_n`` falls, without a clock. It releases
``rst_sync_n`` on the second rising edge of ``clk`` at which ``rst_n`` is high. ``rst_sync_n`` is
the second flop's output and nothing else, so the raw ``rst_n`` reaches only the clear pins of the
two flops. Any pulse that clears them, however short, resets everything behind the synchronizer
and is released two edges after ``rst_n`` rises. A pulse too short to clear them changes nothing.
A path from the pin to the block's clears would instead reach the branches of the reset tree
with different delays and widths, and could clear some state and not the rest with no
synchronized reset to follow. Every handshake output of the ports and the interrupt are also
gated with ``rst_sync_n`` (sample TREADY in the ingest, the others in ``blx_rx_ctrl``), so they
are low whatever the units' flops hold until the release.

``blx_rx_ctrl`` runs from ``rst_sync_n`` and holds the context clear below and the reset gate,
which passes each of its ``NUM_GATED`` inputs (8 at the top: LLR TVALID, retune TVALID, the five
AXI4-Lite ready and valid outputs and the interrupt) while ``rst_sync_n`` is high and drives 0
otherwise. With ``blx_reset_sync`` it holds all of the top's own logic. The top is then wiring
between blocks alone, so the units, laid out one by one, hold every cell of the design.

In simulation a flop is cleared on the falling edge of its clear, not by the level, so flops that
start at 1 while ``rst_n`` is already low stay set until the first clock edge. Every testbench
therefore starts ``rst_n`` high and drives it low before the first clock edge.

``blx_init_seq`` runs from ``rst_sync_n``. While in reset, ``init_busy`` is high and
``init_clear_valid`` is low. On the first edge after release ``init_clear_valid`` rises with
``init_clear_index`` at 0. The index then counts up by one per cycle, and after the cycle with index
31 both ``init_busy`` and ``init_clear_valid`` fall and stay low until the next reset. The clear
therefore takes 32 cycles, covering every link index in both builds, and ``init_busy`` is high for
33 cycles after release. Units clear their per-link state on ``init_clear_valid`` and accept no
transfer on any port while ``init_busy`` is high. A reset during the clear starts it over.

.. list-table:: Cycles after release of ``rst_sync_n``
   :header-rows: 1

   * - Cycle
     - ``init_busy``
     - ``init_clear_valid``
     - ``init_clear_index``
   * - 0 (release edge)
     - 1
     - 0
     - 0
   * - 1 to 32
     - 1
     - 1
     - cycle - 1
   * - 33 on
     - 0
     - 0
     - 0

Protocol checkers
-----------------

``blx_axis_checker #(WIDTH)`` watches one AXI4-Stream port, given its ``tvalid``, ``tready`` and the
concatenation of its payload signals as ``tpayload``. It asserts that ``tvalid`` stays high until
``tready``, that the payload does not change while the transfer is stalled, and that ``tvalid`` is
never unknown after reset. ``blx_axil_checker`` applies the same rules to the five channels of an
AXI4-Lite slave port, whose signal names it shares. It also asserts that a write response comes only
after both the address and the data of a write were accepted in an earlier cycle, and that read
data comes only after an accepted read address.

Both checkers take ``ASSERT_ON``, 1 by default. With it cleared, the assertions are left out and the
rule violations can still be read as the signals ``valid_dropped``, ``payload_changed``,
``response_early`` and ``response_unexpected``, which the checkers' own unit tests use to show that
each rule fires.
