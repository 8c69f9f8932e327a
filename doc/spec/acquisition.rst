Acquisition engine pool
=======================

The pool (``blx_acq_pool``) holds four identical engines that find each hop's sync symbol. An
engine reads the link's 64-sample sync window from the sample buffer, applies the stream gain,
derotates by the link's carried CFO and correlates with the known sync body at the 33 lags from
-16 to +16. Within every window of four neighbouring lags, the lags that hold at least a quarter
of the window's metric are summed, so that a channel whose paths are a few samples apart still
gathers its energy into one value. The strongest window gives the hop's timing from its first
such lag, and the phase between the two halves of those lags' correlations gives the residual
CFO. A cold search repeats this for up to three integer CFO hypotheses and keeps the window with
the largest sum over all four lags. Engines keep no state between searches, so which engine runs
a search never changes its result.

Ports
-----

================================================ ====== =========================================
port                                             dir    use
================================================ ====== =========================================
``sched_pool_grant_valid``, ``_grant``           in     search grant (``blx_search_t``)
``pool_sched_ready``                             out    an engine is idle, ``init_busy`` is low
``acq_buf_rd_valid[c]``, ``acq_buf_rd_req[c]``   out    tile read requests, client c = 2e + antenna
``buf_acq_rd_data[c]``                           in     read data, 2 cycles after the request
``pool_result_valid``, ``pool_result``           out    one result per grant
================================================ ====== =========================================

Grants and results
------------------

A grant is taken in a cycle in which ``sched_pool_grant_valid`` and ``pool_sched_ready`` are
both high, by the lowest-numbered idle engine. The engine stays busy until its result has left,
so there is never more than one result waiting per engine and nothing is queued in the pool.
Results leave one per cycle on ``pool_result_valid``. When several engines finish in the same
cycle they leave in rotating engine order, one cycle apart, and none is lost.

Counted from the cycle in which the grant is taken to the cycle in which the result is valid, a
search takes a fixed time.

============ ============ ============ ================
search       passes       cycles       bound
============ ============ ============ ================
warm         1            112 to 115   160
cold         3            240 to 243   300
============ ============ ============ ================

The upper figure applies when all four engines finish together.

The pool has no sample counts, so the scheduler tells it whether the window is still intact in
the grant's intact bit: for every stream of the link, the count of samples accepted minus the
window's first count, plus the 16-sample margin, is at most 128. An engine runs a search whose
intact bit is clear like any other, but its result is a miss. At the fastest stated input rate
the margin covers the reads of a cold search.

Window read
-----------

Engine e reads antenna A on client 2e and, in the diversity build, antenna B on client 2e + 1.
Antenna A of link k is stream k in the single build and stream 2k in the diversity build, and
antenna B is stream 2k + 1. Window sample i (i = 0 to 63) of an antenna is read at tile address
(win_start + i) mod 128, with ``win_start_a`` or ``win_start_b`` of the grant. It sits at slot
position 32 + i. A pass reads the 64 samples on consecutive cycles, both antennas in the same
cycles, and the passes of a cold search follow each other without a gap.

Gain and derotation
-------------------

Each antenna has its own ``blx_gain_derotate`` (FFT section), with the gain ``gain_a`` or
``gain_b`` of the grant. Sample i of a pass is derotated by the phase i * inc (mod 2^24), where

.. code-block:: text

   warm pass:  inc = inc(cfo_norm)                      (tracking section, at the grant's freq)
   cold pass:  inc = m * 2^19                           (m the pass's hypothesis)

m * 2^19 is m subcarriers of 48 kHz. A cold search ignores the carried CFO, because it runs at a
start or after a run of misses, when the carried value cannot be trusted.

Correlation
-----------

The sync body x[n] (n = 0 to 31) is the time-domain sum of the bin values of the numerology
section, x[n] = sum_k X[k] exp(j 2 pi k n / 32). ``scripts/gen_sync_table.py`` scales it so that
the largest real or imaginary part is 7, rounds each part to the nearest integer and writes the
reference q[n] with 4-bit parts into ``rtl/acq/blx_sync_table_pkg.sv``. The reference energy
(the sum of ``|q[n]|^2``) is 572. For lag L the body starts at window sample 16 + L, and with y the derotated
samples

.. code-block:: text

   C1(L) = sum_{n=0..15} y[16 + L + n] * conj(q[n])
   C2(L) = sum_{n=0..15} y[32 + L + n] * conj(q[16 + n])

Both sums are exact (20 bits). Each half is a transposed FIR on the sample stream, and C1 is
delayed by 16 samples to meet C2 of the same lag, so one lag completes per cycle from window
sample 31 on. Splitting the body keeps a CFO of 20 kHz, which turns the phase by 75 degrees over a
half, from costing more than 0.6 dB.

Lag metric
----------

With each correlation truncated to 16 bits, C' = C >>> 4, lag L of pass p has

.. code-block:: text

   m(L) = sum over antennas of |C1'|^2 + |C2'|^2       (33 bits)
   x(L) = sum over antennas of C2' * conj(C1')         (33 bits per part)

for L = -16 to +16. Lags outside that range are not searched, and a window sum that reaches past
them counts them as zero (m = 0 and x = 0).

Window sum and timing
---------------------

Two paths of equal power a few samples apart split the correlation into two peaks of half the
power each, so a single lag holds only half of the body's energy. We therefore look at windows of
four lags, which is the delay range of the channel model of the equalizer section, and gather the
lags of a window that carry a path. The window of T (T = -16 to +16) holds the lags T - 1 to
T + 2, so T = -16 holds the lags -17 to -14 and T = +16 holds +15 to +18. With k (0 to 3) the
position of lag T - 1 + k in the window, the search forms:

.. code-block:: text

   M(T)         = m(T - 1) + m(T) + m(T + 1) + m(T + 2)              (35 bits, exact)
   strong(T, k) = 4 * m(T - 1 + k) >= M(T)
   S(T)         = sum over strong k of m(T - 1 + k)                 (35 bits, exact)
   X(T)         = sum over strong k of x(T - 1 + k)                 (35 bits per part, exact)
   k0(T)        = the smallest strong k
   F(T)         = T - 1 + k0(T)                                     (the first strong lag)
   timing(T)    = min(F(T) + 1, +16) = min(T + k0(T), +16)

A lag is strong when it holds at least a quarter of its window's metric, and the largest lag of
a window always is, so every window has a strong lag. A lag outside -16 to +16 has m = 0 and
x = 0. It can only be strong in a window whose four lags are all zero, where it adds nothing to S
or X and gives a timing inside -16 to +16 all the same.

S is the detection metric. Over a flat channel the path's lag is the only strong one, and the
sidelobes of its neighbours, each about a sixteenth of the path, stay out. S is then the
single-lag metric of the release, with its margin at low SNR. Two equal paths each hold about
half of M, so both are strong and S gathers their energy. The cross term takes the same lags,
which keeps the fixed-phase sidelobes of the sync body out of the CFO estimate while two paths
both stay in.

The timing puts the first strong lag at -1. Every strong lag of the window then lies at -1 to +2
from the timing, which is exactly where the equalizer's interpolation expects its taps, whatever
the sidelobes do. A weaker echo that is not strong does not move the timing, so an echo up to
three samples after the first path also lies inside that range. The limit at +16 applies only
when the first strong lag is +16, and then puts it at 0 and a second path at +17 at +1.

For example, a flat channel at lag L0 gives S(T) = m(L0) for the four windows T = L0 - 2 to
L0 + 1. The earliest of them wins the tie, F = L0 and the timing is L0 + 1, so the path sits at -1
unless noise raises the lag before it to a quarter of the window. Two equal paths at +3 and +5 are both strong in T = 3 and T = 4, and either window gives
F = +3 and timing +4, which puts them at -1 and +1. Two paths at +16 and +17 give F = +16 and
timing +16. A main path at L0 with a 0.5 echo at L0 + 2 usually has only the main lag strong,
because the body's correlation two samples off is about -0.25 of its peak and cancels most of the
echo's lag, so the timing is L0 + 1 and the echo sits at +1.

The peak of a warm search is the window with the largest S(T). A cold search ranks the windows
of all its passes by M(T) instead and takes the largest. A later window or pass replaces the peak
only with a strictly larger value, so ties go to the earliest window of the earliest pass. The
peak keeps its timing, pass, S, X and the four lag metrics with their strong flags, which the hit
test reads. The strong lags, S, X and the timing of the peak window are formed as above whichever
value ranked it.

We rank a cold search by M because a wrong hypothesis leaves a CFO of a subcarrier or more, which
smears the correlation over the neighbouring lags. An echo's lag can then reach a quarter of its
window and add to S, while the right hypothesis has its main lag alone strong. For example, a path
with a 0.49 echo two samples late, 30 dB and a CFO of -11.3 kHz gave S = 3,278,404 under
hypothesis 0 and 3,571,649 under hypothesis -1, whose 36.7 kHz left its lags at 2,590,223,
169,597, 981,426 and 143,370. The angle of hypothesis -1 then fails the angle test and the search
misses. M sums the same lags whether or not they are strong, so the smearing moves energy inside
the window without adding to it, and the right hypothesis usually keeps the larger M. In the float
model of the Threshold subsection this channel, run at all 360 whole-degree echo phases, took
hypothesis 0 every time when ranked by M, and hypothesis -1 in 9 searches when ranked by S. A warm
search keeps S because there M loses searches with paths at the edge of the span (see Threshold).

In the hardware the lags of a pass leave the correlator one per cycle, from -16 to +16, followed
by two lags of value zero for +17 and +18. A pair sum m(L) + m(L - 1), with m(-17) = 0, is formed
in one stage and the window M(L - 2) = pair(L) + pair(L - 2) in the next. The strong test takes
one stage. The next forms the pair sums of the strong lags' metrics and cross terms and k0, and
the last one S, X and the timing with its limit. M is carried alongside these three stages, and
the peak compares M or S according to the grant's cold bit. The windows that this stream forms for
T = -18 and T = -17 at the start of each pass are not candidates.

Threshold
---------

The window energy is E = sum over antennas and the 64 samples of the first pass of ``|y|^2``
(31 bits). With the peak's strong lags, and every product exact:

.. code-block:: text

   lag_limit  = (E * threshold * 572) >> 18
   pair_limit = lag_limit + (lag_limit >> 3) + (lag_limit >> 4)
   P          = sum over the peak's strong lags with 2 * m >= pair_limit of m    (35 bits)

   hit when some strong lag of the peak has m > lag_limit, or P > pair_limit

The first part is the release's single-lag test, since m > lag_limit says that the normalized
lag metric m * 256 / (E * 572) exceeds threshold / 1024. The largest lag of the peak is always
strong, so it is the one that decides. The second part catches two paths that split the energy.
Their strong lags each reach about 0.59 of the lag limit and together exceed 19/16 of it. The
threshold is 124 (0.121), which is the register's reset value and the value of the tests.

In the hardware the lag limit takes five stages after the last window and the pair limit, the
half-limit test, the pair sums of the counted lags, P and the test one stage each. All of them end
inside the CORDIC's latency, so the hit test adds nothing to the search times of the table in
Grants and results.

We do not test S itself against one limit. Noise alone spreads its energy evenly over the four
lags of a window, so all of them are usually strong and S of noise is close to M. To keep the
release's rate of false hits, a limit on S would have to sit at about 179 / 1024 (an earlier run
of the same model over 400,000 noise windows), while a flat
channel at 8 dB has its 1st percentile of S at 0.169 and the 8 dB channel with an echo at 0.142.
Counting only lags that reach half the pair limit keeps the small lags of noise out of P, and the
pair limit above the lag limit pays for the second lag that noise can bring in.

The threshold and the pair factor were set with a float model of the search
(``scripts/acq_threshold_stats.py``, the same lag metric, windows, strong test, timing and hit
test without the truncations, seed 2026). It runs 1,600,000 noise-only windows, and 20,000
searches per channel with random lags and CFOs of +-20 kHz. A search counts as missed when it does
not hit or when its timing leaves a path outside -1 to +2. An echo is drawn with a random phase
and the channel is scaled to unit power.

================================================== ============ ============ ============
case                                               threshold    threshold    threshold
                                                   122          124          126
================================================== ============ ============ ============
noise alone, hits (release, single lag over        153          112          87
113 / 1024: 147)
flat, 8 dB                                         0            0            0
8 dB, echo of 0 to 0.5 one or two samples late     23           25           28
two equal paths 1 apart, equal phase, 30 dB        0            0            0
two equal paths 1 apart, random phase, 30 dB       14           27           60
two equal paths 2 apart, equal phase, 30 dB        40           58 (0.29 %)  95
two equal paths 2 apart, random phase, 30 dB       5            7            11
two equal paths 3 apart, equal or random phase     0            0            0
echo of 0.33 to 0.5 one or two samples late, 20 dB 0            0            0
echo of 0.33 to 0.5 three samples late, 20 dB      4            4            4
equal paths at +16 and +17, 30 dB (2,000)          4            4            4
================================================== ============ ============ ============

124 is the lowest threshold at which noise alone hits less often than the release. The same runs
with the pair limit at 18/16 and 20/16 of the lag limit (``--pair-factor``) place the balance:

=================================== ================ ================ ================
pair limit, threshold               noise alone,     8 dB, echo,      two paths 2
                                    hits             missed           apart, equal
                                                                      phase, missed
=================================== ================ ================ ================
18/16, 128                          143              32               32
19/16, 124                          112              25               58
20/16, 120                          104              19               101
=================================== ================ ================ ================

At 18/16 the lowest threshold that keeps under the release's noise figure is 128, and only by the
statistical spread of the run. It also loses more of the 8 dB searches with an echo, which is
the tightest case at the top level. 20/16 loses two-path searches. We keep 19/16 at 124.

Where the peak lay on the path, the first path sat at -1 from the timing in every two-path search
and every echo search at 20 dB, and in all but one of the searches at 8 dB with an echo. Over the flat channel at 8 dB it sat at -1 in 19,438 searches and at 0 in 562, where
noise and a sidelobe raised the lag before the path to a quarter of the window. The misses of the
echo at three samples, of the paths at +16 and +17 and 6 of the 25 at 8 dB with an echo are
searches whose peak lay on a window far from the path. There the lags of the data symbols around
the sync symbol, all four of about equal size, gave an S above that of the path.

Two paths at +16 and +17 hit only when the sidelobe of the second path adds to lag +16, which
holds about half of the energy. With the channel of the pilot-null test (1 and 0.99 one sample
apart, the second turned to put a null on one pilot, 30 dB), the model finds 1,978 and 1,985 of
2,000 such searches with the null on pilot -11 and +11, but only 11 and 48 with the null on -4 and
+4. The second path lies past the search span, and a lag limit low enough to catch them would let
noise through far more often than the release.

A cold search was run through the same model (``--cold``) over 20,000 channels per SNR, each with
an echo of 0 to 0.5 one or two samples late, a random echo phase and a CFO uniform over
+-20 kHz, and each channel through the hypotheses of every round. A search counts as missed when
it does not pass the hit test and the angle test, or when its timing leaves a path outside -1 to
+2. Its CFO is wrong when the hypothesis plus the angle of X over D is more than 24 kHz from the
channel's. Round 2 does not hold hypothesis 0, so it is expected to miss about a third of these
channels.

========================= ============== ============== ============== ==============
channel, round            missed, by S   missed, by M   wrong CFO,     wrong CFO,
                                                        by S           by M
========================= ============== ============== ============== ==============
30 dB, round 0            85             0              0              0
30 dB, round 1            0              0              0              0
30 dB, round 2            6,966          6,729          4              1
8 dB, round 0             189            16             0              0
8 dB, round 1             22             13             0              0
8 dB, round 2             7,794          7,503          3              0
========================= ============== ============== ============== ==============

Noise alone, run through the three passes of round 0 in 1,600,000 windows, hit 270 times when
ranked by S and 279 times when ranked by M, which is within the spread of the run.

Gating every candidate window by its cross term instead (admitting it only when
Re X + |Im X| >= 0, which is the angle test without the CORDIC) and keeping S missed 0 and 58 in
round 0 at 30 dB and 8 dB, and it needs a stage more in front of the peak. Ranking warm searches by
M as well was run with ``--peak window``. It kept noise alone at 114 hits, the flat channel at 0
and the two-path cases as in the first table, and lowered the 8 dB echo misses from 25 to 20 and
those of the echo three samples late from 4 to 0. It raised the misses of the paths at +16 and +17
from 4 to 29, and with the pilot null on -11 and +11 from 22 to 77 and from 15 to 45 of 2,000, so
warm searches keep S.

The pool bench measures the same rule bit-exact at rates it can resolve, as the Verification
subsection says.

Residual CFO
------------

The phase of the peak's cross term X is the CFO left after derotation, accumulated over the
distance between the two halves. Every path of the window turns its own cross term by the same
angle, so the sum adds them in phase, weighted by their power. That distance is not 16 samples. The reference puts its energy unevenly
over each half, so a CFO turns C1 and C2 by its phase step times the weight centroid of their own
half, and the cross term turns by the step times

.. code-block:: text

   D    = 16 + c2 - c1 = 13.98490 samples
   c1   = sum_{n=0..15} n * w[n] / sum_{n=0..15} w[n]
   c2   = sum_{n=0..15} n * w[16 + n] / sum_{n=0..15} w[16 + n]
   w[n] = Re(x[n] * conj(q[n]))

With 16 in place of D every CFO reads about 13 % low, so that 20 kHz reads 17.3 kHz.

Both parts of X are shifted right arithmetically by the smallest n (0 to 17) that brings both
into 18 bits, and the shared CORDIC (IN_W = 18) gives the angle a in units of 2 pi / 2^16.

The 4-bit reference also turns the cross term by a fixed angle of its own. At zero CFO the two
half correlations of the unquantized body with q are 0.010992 rad apart, with C2 behind C1, which
would read as a CFO about 192 Hz low at every offset. We take this angle off before scaling:

.. code-block:: text

   residual_inc = ((a - SYNC_ANGLE_BIAS) * 18745 + 2^9) >>> 10     (24 bits, 2 pi / 2^24 per sample)

=================== ======================= ===============================================
constant            value                   meaning
=================== ======================= ===============================================
``SYNC_ANGLE_BIAS`` -115, signed 16 bits    angle of C2 * conj(C1) for the unquantized body
                                            x at zero CFO, in units of 2 pi / 2^16, rounded
                                            to the nearest integer
``SYNC_CFO_SCALE``  18745, signed 16 bits   2^18 / D rounded to the nearest integer
=================== ======================= ===============================================

``scripts/gen_sync_table.py`` computes both constants and writes them into the table. Every step
is exact, with no wrap:

* a - SYNC_ANGLE_BIAS = a + 115 lies in -32653 to +32882 and is held in 17 bits. An angle close to
  a positive half turn is not wrapped to a negative one.
* The product lies in -612,080,485 to +616,373,090 and is exact in 32 bits.
* Adding 2^9 before the arithmetic shift rounds to the nearest step, with halves rounded up.
* The result lies in -597,735 to +601,927 (about -54.7 to +55.1 kHz), so its low 24 bits hold it
  as a signed value.

The hardware folds the bias into the rounding constant, forming a * 18745 + 2,156,187
(2^9 + 115 * 18745), which is the same number, so the correction costs no stage. The multiply has
its own pipeline stage after the CORDIC, and the rounding add feeds the result register.

Some error remains with a noise-free flat channel. The curvature of the angle makes a CFO of
-20 kHz read about 30 Hz high and one of +20 kHz about 10 Hz low, and the CORDIC, the constants
and the rounding add less than 5 Hz.

A cold hit also needs ``|a| <= 24576``, three quarters of a half turn, tested on the CORDIC angle
a of the peak's X before the bias is taken off. Every hypothesis is searched with the same windows,
strong lags and M, and the peak is taken over all of them before the hit test and the angle test. When the true offset lies a whole subcarrier or more from every
hypothesis of the round, the angle is near a half turn and ambiguous, so the search reports a miss
instead of a wrong integer CFO.

Cold schedule
-------------

A cold search makes three passes, the most that fit in 300 cycles. The five hypotheses are taken
in the cyclic order 0, -1, +1, -2, +2, and round r starts at entry 3r mod 5.

=========== ====================== =====================
cold_round  hypotheses, in order   note
=========== ====================== =====================
0           0, -1, +1
1           -2, +2, 0
2           -1, +1, -2
3 to 7      as round 0             not produced by the timebase
=========== ====================== =====================

Rounds 0 and 1 together test all five, so any three consecutive cold hops do.

Result
------

================= ===================================================================
field             value
================= ===================================================================
link, epoch, hop  from the grant
freq, cold        from the grant
hit               the threshold test, and for a cold search the angle test
offset            the peak's timing on a hit, 0 on a miss
int_cfo           the peak's hypothesis on a cold hit, 0 otherwise
residual_inc      as above on a hit, 0 on a miss
metric            the peak's strong-lag metric S >> 19 (16 bits), hit or miss
================= ===================================================================

The total CFO that a hit measures is inc of the derotation plus residual_inc, per sample.

Verification
------------

``dv/unit/acq_pool`` runs both builds against a transmitter of the slot (random QPSK symbols
around the sync symbol), a flat or two-path channel, CFO, AWGN and 12-bit quantization, all
written as SystemVerilog classes. Signal power is 700^2 per sample. Every result is compared field
by field with the reference model on the same window and grant, and every search time with the
table of Grants and results. A search counts as acquired when it is a hit with a total CFO within
10 kHz of the truth and a timing that holds every path of every antenna at -1 to +2 samples from
it. The bench also counts the hits that leave a path outside that range and the acquired searches
whose first path is not at -1. Every miss is printed, and the bench runs at threshold 124.

Noise-only windows hold noise at the signal's own level (700 rms per sample) and nothing else,
which lets the 16-bit metric field resolve the peak. A false hit is any hit on such a window. The
limits are what the release's single-lag search gave at its threshold of 113 over seeds 1 to 3:
no false hit in 6,000 warm windows, one in 3,000 cold windows and none in 1,500 windows of the
diversity build.

The figures are those of ``make test TEST=acq_pool`` over seeds 1 to 3 (the fourth run, seed 1
from a random initial state, gives the figures of seed 1). The release column is the single-lag
search of release 1.0, judged by its own rule (exactly the true lag).

=============================================== ============== ============== =================
case                                            required       release        seen
=============================================== ============== ============== =================
2,000 searches at 8 dB, lag and CFO (+-20 kHz)  99 %           2,000 of 2,000 2,000 of 2,000 in
random per search, single build                                               every seed
200 such searches, diversity build              99 %           200 of 200     200 of 200
two equal paths 1, 2 and 3 samples apart at     99 % each      \-             200 of 200 each,
30 dB, 200 searches each, both paths in the                                   every seed
span
echo of 0.33 and of 0.5, one and two samples    all, every     \-             200 of 200, first
late, 20 dB, 50 searches each                   path at -1 to                 path at -1 in all
                                                +2
cold, echo of 0.3 to 0.5 two samples late,      99 % in rounds \-             300 of 300 in
30 dB, CFO +-20 kHz, 300 searches in each of    0 and 1, no                   rounds 0 and 1,
rounds 0, 1 and 2                               hit with the                  190 to 206 of 300
                                                CFO more than                 in round 2, no
                                                10 kHz off                    wrong CFO
two equal paths at -16 and -15, 30 dB, 50       99 %           \-             50 of 50
searches
two equal paths at +16 and +17, 30 dB, 50       no hit with a  \-             29, 28 and 30 of
searches                                        path outside                  50, the rest
                                                -1 to +2                      missed
noise alone, 2,000 warm searches                no false hit   none           none
noise alone, 1,000 cold searches                at most one    one            none, one in seed
                                                                              2, none
noise alone, 500 warm searches, diversity       no false hit   none           none
lags -16, 0, +16 and CFO +-20 kHz at 20 dB      all            all            all
noise-free, CFO -20, -7, 0, +7 and +20 kHz,     total CFO      -16 to +26 Hz  -16 to +31 Hz
warm and cold (round 0)                         within 500 Hz
noise-free, 41 CFOs evenly from -20 to +20 kHz, mean total CFO +3.0 Hz warm,  +2.4 to +3.0 Hz
warm and cold (round 0)                         error within   +3.2 Hz cold   warm, +2.5 to
                                                30 Hz                         +3.4 Hz cold
carried CFO of 61 and -83 kHz, warm             all            all            all
gain of 4.0 on a quiet stream                   all            all            all
two-path channel, second path 0.5 at 1 or 2     all            all            all
samples, 20 searches
cold, m = -2 to +2 in every round               tested m hits  all            all
                                                with int_cfo =
                                                m, others miss
                                                or hit right
noise alone at the 8 dB level, 20 searches      no hit         none           none
diversity, peaks one sample apart               one timing,    10 of 10       10 of 10
                                                one CFO
cold and warm results in the same cycle         both delivered both           both
search time, warm and cold                      112 to 115,    106, 233       112 to 113, 240
                                                240 to 243
results against the reference model             all equal      \-             all 7,685 in
                                                                              every seed
grant in the first ready cycle after a reset    acquired       acquired       acquired
=============================================== ============== ============== =================

acq_pool passes on all four runs. The cold searches with an echo are counted per round, as
misses, as hits on an integer CFO other than the nearest and as hits whose CFO is more than
10 kHz off. Rounds 0 and 1 hold hypothesis 0, which is the nearest for every CFO of the case, and
neither missed in any seed. Round 2 does not hold it, so about a third of its searches miss as the
Threshold subsection expects, and every hit of round 2 came from hypothesis -1 or +1 with the
total CFO right. In round 0, two searches of seed 2 and two of seed 3 hit on hypothesis -1 or +1
with the total CFO right. With the peak ranked by S in cold searches as well, round 0 missed 8, 6
and 3 of 300 in seeds 1 to 3 and the case failed in seeds 1 and 2.

In every acquired search of the bench the first path sat at -1 from the timing, the flat channel
at 8 dB included. The Threshold subsection expects the lag before the path to become strong in
about 3 % of those searches, so the bench's noise may raise that lag less often than the float
model's. The release's search times are those of its own table
(106 to 109 and 233 to 236).

The bench also prints the normalized strong-lag metric S * 256 / (E * 572) at the peak, taken
from the 16-bit metric field and the bench's own window energy, against threshold / 1024 = 0.121.
It is given here for comparison with the release, whose single-lag metric at the peak had a mean
of 0.213 at 8 dB and 0.046 on warm noise. Noise alone often passes 0.121 in S, because it makes
two or more lags strong, and it is the lag and pair limits that keep it out.

=========================================== ========== ======= =========================
seed 1                                      searches   mean    spread
=========================================== ========== ======= =========================
8 dB, flat, single build                    2,000      0.213   min 0.154, 1st
                                                               percentile 0.170
8 dB, flat, diversity build                 200        0.214   min 0.173
noise alone, warm, single build             2,000      0.080   99th percentile 0.125,
                                                               max 0.164
noise alone, cold, single build             1,000      0.079   max 0.172
=========================================== ========== ======= =========================

A cold peak is ranked by M, so on noise its S is often below the largest S of the search. Ranked
by S, the same cold windows gave a mean of 0.091.

``top_acq_multipath`` (single build, every link for 8 hops) and ``top_acq_multipath_div``
(diversity build, every link for 15 hops) give every hop the channel of the pilot-null test, two
paths of amplitude 1 and 0.99 one sample apart with a pilot in the null, at 30 dB and threshold
124. Offsets are drawn per hop from -16 to +16 and CFOs per link within +-20 kHz. Every packet
and every equalized bin is compared with the reference model. The runs print every miss and fail
when more than 1 % of the hops received whole miss. They print the CFO that each hit leaves
against the CFO sent (the model's folded estimate, which the bit-exact packets tie to the design)
and fail when a cold hit is half a subcarrier or more off. For every acquired hop they compare the
EVM of the first data symbols, 0 to 2, with that of the later ones, 3 to 13 or up to the last
one sent. The EVM is the error power over the signal power of the design's equalized data bins
against the points sent, and a hop fails when its first symbols are more than 1 dB worse (the L1
check).

================================================ ======== ================= =================
measure                                          required release           this design
================================================ ======== ================= =================
hops acquired, single build (top_acq_multipath)  99 %     197 of 256        254 of 256
                                                          (77.0 %)          (99.22 %)
the same, both paths inside the search span      \-       186 of 244        244 of 244
hops acquired, diversity build                   99 %     190 of 240        238 of 240
(top_acq_multipath_div)                                   (79.2 %)          (99.17 %)
the same, both paths inside the search span      \-       180 of 228        228 of 228
cold hits on a wrong subcarrier                  none     none              none
worst CFO left by a hit, single and diversity    \-       -4,312 and        -4,272 and
                                                          -2,525 Hz         -2,420 Hz
acquired hops whose data symbols 0 to 2 are more none     125 of 197 and    136 of 254 and
than 1 dB worse than 3 to 13, single and                  122 of 190        153 of 238
diversity (L1)
================================================ ======== ================= =================

Both lines fail, on the L1 check alone. Every miss is a warm search of a hop at offset +16 whose
second path at +17 lies past the span, with the null on pilot -4 or +4, as the Threshold
subsection predicts. Each build misses two such hops, which is 0.78 % of 256 and 0.83 % of 240.
With cold searches ranked by S the single build also missed the cold search of one such hop and
failed the 1 % limit with 253 of 256 (98.83 %).

Ranking by M changed the outcome of two cold searches in the single build, both at offset +16. One
that missed now hits with 2,250 Hz left. The other hit on hypothesis 0 with 1,431 Hz left and now
hits on hypothesis -1 with -4,272 Hz left, which is the worst CFO of either run and leaves its
first data symbols 6.6 dB worse than the later ones. The diversity build's cold searches gave the
same results as before.

The L1 check fails on more than half of the acquired hops, as it did on the release, and the
failures follow the CFO that the search leaves. Tracking removes that CFO only over the first
symbols. Sorted by the CFO left by each hit, the hops more than 1 dB worse were:

============================ ================== =====================
CFO left by the search       top_acq_multipath  top_acq_multipath_div
============================ ================== =====================
under 300 Hz                 23 of 103          32 of 108
300 to 700 Hz                7 of 20            2 of 8
700 to 1,000 Hz              25 of 40           39 of 41
1,000 to 1,500 Hz            61 of 71           70 of 71
1,500 Hz or more             20 of 20           10 of 10
============================ ================== =====================

Above 700 Hz almost every hop fails, and the largest differences (up to 7.8 dB single and 9.1 dB
diversity) are hops with 1.5 to 2.8 kHz left. In this channel the two paths pull the estimate by
about 1 kHz in either direction in close to half of the hits. The hops that fail with less than
300 Hz left are up to 5.1 dB worse and have a different cause, which we have not traced. The 1 dB limit
was kept.

The 8 dB target is measured at the top level by ``top_acq_8db`` (every link for 63 hops, offsets
+-16, CFO +-20 kHz, the testbench's echo of up to 0.5 one or two samples late), which runs with
the model so that the testbench can follow the timing the search reports. It acquired 2,016 of
2,016 hops (100 %) at threshold 124. The window-sum search that this one replaced gave 1,987
(98.56 %) at its threshold of 107, and the release 2,016 at 113.
