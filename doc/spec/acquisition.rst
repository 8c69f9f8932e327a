Acquisition engine pool
=======================

The pool (``blx_acq_pool``) holds four identical engines that find each hop's sync symbol. An engine
reads the link's 64-sample sync window from the sample buffer, applies the stream gain, derotates by
the link's carried CFO and correlates both halves of the sync body with one 13-sample reference at
the 33 lags from -16 to +16. Within every window of four neighbouring lags, the lags that hold at
least a quarter of the window's metric are summed, so that a channel whose paths are a few samples
apart still gathers its energy into one value. The strongest window gives the hop's timing from its
first such lag, and the phase between the two halves of those lags' correlations gives the residual
CFO. A warm search passes over every window whose cross term points backwards, which keeps many of
the sync body's sidelobes 16 lags from a path from winning. A cold search repeats this for up to
three integer CFO hypotheses and keeps the window with the largest sum over all four lags. Engines
keep no state between searches, so which engine runs a search never changes its result.

Ports
-----

================================================ ====== =========================================
port                                             dir    use
================================================ ====== =========================================
``sched_pool_grant_valid``, ``_grant``           in     search grant (``blx_search_t``)
``pool_sched_ready``                             out    an engine is idle, ``init_busy`` is low
``acq_buf_rd_valid[c]``, ``acq_buf_rd_req[c]``   out    tile read requests, client c = 2e + antenna
``buf_acq_rd_data[c]``                           in     read data, 2 cycles after the request
``ingest_count``                                 in     accepted samples per stream, 32 x 32 bits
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
warm         1            110 to 113   160
cold         3            238 to 241   300
============ ============ ============ ================

The upper figure applies when all four engines finish together.

The scheduler tells the pool in the grant's intact bit whether the window was still readable
while the grant was loaded and waited: for every stream of the link, the count of samples
accepted minus the window's first count, plus the 16-sample margin, is at most 128. An engine
runs a search whose intact bit is clear like any other, but its result is a miss.

The ingest goes on writing while an engine reads, so each engine also watches its own window. It
registers ingest_count of its link's streams in every cycle and stops reading once, on a count
two cycles old, a stream has accepted more than win_start + 126 samples. The next two samples
could then reach the window's first word. The search's remaining reads are left out, zeros take
their place in the correlation, and the result is a miss whatever the peak, like that of a
search whose intact bit is clear. Its metric and window energy, and with them the quiet bit,
come from the samples read before the loss with zeros after it. A loss after the last read
changes nothing. Within the input limits the watch never fires. The grant's intact bit holds the
counts at win_start + 111 or below, and in the 196 cycles to a cold search's last read the
fastest rate with its 8-sample burst adds at most 12 samples. Above the limits it does fire. With streams at half a sample per cycle, a
cold search granted as its window closes loses the window early in its third pass.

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
section, x[n] = sum_k X[k] exp(j 2 pi k n / 32). Only even bins are occupied, so
x[n + 16] = x[n], and the cyclic prefix continues the same sequence. ``scripts/gen_sync_table.py``
scales one period so that the largest real or imaginary part is 7, rounds each part to the
nearest integer (halves up) and writes the reference q[n] (n = 0 to 15) with 4-bit parts into
``rtl/acq/blx_sync_table_pkg.sv``:

======== === === === === === === === === === === === === === === === ===
n          0   1   2   3   4   5   6   7   8   9  10  11  12  13  14  15
======== === === === === === === === === === === === === === === === ===
Re q[n]    4  -5  -5   4   2   4   2  -5  -4  -1   5   2  -2   2  -2  -1
Im q[n]    7   6   3  -1   0   6  -4  -4   7  -2  -7  -3  -4  -1  -1   0
======== === === === === === === === === === === === === === === === ===

Only q[0] to q[12] are used. For lag L the body starts at window sample 16 + L, and with y the
derotated samples one 13-tap correlation serves both halves:

.. code-block:: text

   r(s)  = sum_{n=0..12} y[s + n] * conj(q[n])
   C1(L) = r(16 + L)
   C2(L) = r(32 + L)

The sums are exact. Their widths follow from the table, since a part of r is at most
``2048 * sum_{n=0..12} (|Re q[n]| + |Im q[n]|)`` = 202,752 in magnitude, since the derotated
samples are saturated to 12 bits (FFT section). The hardware runs one transposed FIR per antenna and delays its output by 16 samples to
form C1 of the lag whose C2 leaves the FIR, so one lag completes per cycle.

Both halves see the same 13 samples of the same sequence 16 samples apart. For any set of paths
h_p at lags L_p and a residual CFO of w radians per sample, every sample that C2(L) reads is the
sample that C1(L) reads 16 samples earlier, turned by 16 w, as long as both lie inside the sync
symbol of every path. Then

.. code-block:: text

   C2(L) = exp(j 16 w) * C1(L)

holds exactly, noise aside. C1(L) reads samples 16 + L to 28 + L and C2(L) samples 32 + L to
44 + L, while the sync symbol of a path at lag L_p covers 8 + L_p to 47 + L_p. The identity
therefore holds at every lag from L_p - 8 to L_p + 3 of every path. This is why 13 samples are
used and not 16. The three samples left out keep C2 clear of data symbol 0's prefix up to three
lags after the first path, so over a channel of the equalizer's delay range every lag of the
window that starts at the first path (or one lag before it) keeps the identity. The cost is
13/16 of the correlation energy (0.9 dB), which the lag metric below wins back.

Lag metric
----------

With each correlation shifted right by four bits, C' = C >>> 4, lag L of pass p has

.. code-block:: text

   P1(L) = sum over antennas of |C1'|^2
   P2(L) = sum over antennas of |C2'|^2
   m(L)  = 2 * min(P1(L), P2(L))
   x(L)  = sum over antennas of C2' * conj(C1')

for L = -16 to +18. The lags +17 and +18 lie past the search span, but the 64-sample window
holds their samples (C2(+18) reads window samples 50 to 62), so they are formed like the others
and count in the windows of T = +15 and +16. A path at +17 then adds to the window of a path at
+16 instead of being lost. Lag -17 would need a sample before the window and counts as zero
(m = 0 and x = 0).

Where the identity above holds, ``|C1| = |C2|``, so m is the value that P1 + P2 would give. Twice
the smaller of the two differs from the sum in two places. On noise alone, twice the smaller of two
independent exponential values has the tail exp(-t) where the sum has (1 + t) exp(-t), so the
same rate of false hits allows a threshold about a fifth lower. At the sidelobes 16 lags either
side of a path (Sidelobes below), one half is the true correlation and the other is a partial
one, and the minimum takes the partial one.

Window sum and timing
---------------------

Two paths of equal power a few samples apart split the correlation into two peaks of half the
power each, so a single lag holds only half of the body's energy. We therefore look at windows of
four lags, which is the delay range of the channel model of the equalizer section, and gather the
lags of a window that carry a path. The window of T (T = -16 to +16) holds the lags T - 1 to
T + 2, so T = -16 holds the lags -17 to -14 and T = +16 holds +15 to +18. With k (0 to 3) the
position of lag T - 1 + k in the window, the search forms:

.. code-block:: text

   M(T)         = m(T - 1) + m(T) + m(T + 1) + m(T + 2)              (exact)
   strong(T, k) = 4 * m(T - 1 + k) >= M(T)
   S(T)         = sum over strong k of m(T - 1 + k)                 (exact)
   X(T)         = sum over strong k of x(T - 1 + k)                 (exact)
   k0(T)        = the smallest strong k
   F(T)         = T - 1 + k0(T)                                     (the first strong lag)
   timing(T)    = min(F(T) + 1, +16) = min(T + k0(T), +16)

A lag is strong when it holds at least a quarter of its window's metric, and the largest lag of
a window always is, so every window has a strong lag. Lag -17 has m = 0 and x = 0. It can only be
strong in a window whose four lags are all zero, where it adds nothing to S or X and gives a
timing inside -16 to +16 all the same.

S is the detection metric. Over a flat channel the path's lag is the only strong one, and the
sidelobes of its neighbours, each about a thirtieth of the path, stay out. S is then a
single-lag metric, with its margin at low SNR. Two equal paths each hold about
half of M, so both are strong and S gathers their energy. The cross term takes the same lags,
which keeps the fixed-phase sidelobes of the sync body out of the CFO estimate while two paths
both stay in.

The timing puts the first strong lag at -1. Every strong lag of the window then lies at -1 to +2
from the timing, which is exactly where the equalizer's interpolation expects its taps, whatever
the sidelobes do. A weaker echo that is not strong does not move the timing, so an echo up to
three samples after the first path also lies inside that range. The limit at +16 applies only
when the first strong lag is +16 or later. A first strong lag at +16 then sits at 0 and a second
path at +17 at +1, and a path found at +17 or +18 alone sits at +1 or +2.

For example, a flat channel at lag L0 gives S(T) = m(L0) for the four windows T = L0 - 2 to
L0 + 1. The earliest of them wins the tie, F = L0 and the timing is L0 + 1, so the path sits at -1
unless noise raises the lag before it to a quarter of the window. Two equal paths at +3 and +5 are both strong in T = 3 and T = 4, and either window gives
F = +3 and timing +4, which puts them at -1 and +1. Two paths at +16 and +17 give F = +16 and
timing +16. A main path at L0 with a 0.5 echo at L0 + 2 usually has only the main lag strong,
because the body's correlation two samples off is about -0.27 to -0.30 of its peak and cancels
most of the echo's lag, so the timing is L0 + 1 and the echo sits at +1.

The peak of a warm search is the window with the largest S(T) among those with Re X(T) > 0 (the warm
guard, see Sidelobes). A window with Re X(T) <= 0 ranks as zero. A cold search ranks the windows of
all its passes by M(T) instead and takes the largest, with no guard. The first window (T = -16 of
the first pass) always starts the peak, and a later window or pass replaces it only with a strictly
larger value, so ties go to the earliest window of the earliest pass. When no window of a warm
search passes the guard, the peak therefore stays at T = -16 and the search misses. The peak keeps
its timing, pass, S, X and the four lag metrics with their strong flags, which the hit test reads.
The strong lags, S, X and the timing of the peak window are formed as above whichever value ranked
it.

We rank a cold search by M because a wrong hypothesis leaves a CFO of a subcarrier or more, which
smears the correlation over the neighbouring lags. An echo's lag can then reach a quarter of its
window and add to S, while the right hypothesis has its main lag alone strong. For example, with
the release's sync body a path with a 0.49 echo two samples late, 30 dB and a CFO of -11.3 kHz
gave S = 3,278,404 under hypothesis 0 and 3,571,649 under hypothesis -1, whose 36.7 kHz left its
lags at 2,590,223, 169,597, 981,426 and 143,370. The angle of hypothesis -1 then fails the angle test and the search
misses. M sums the same lags whether or not they are strong, so the smearing moves energy inside
the window without adding to it, and the right hypothesis usually keeps the larger M. In the
release's float model this channel, run at all 360 whole-degree echo phases, took hypothesis 0
every time when ranked by M, and hypothesis -1 in 9 searches when ranked by S. The cold rounds of
the Threshold subsection show the same choice with the equal-halves body. A warm search keeps S
because there M loses searches with paths at the edge of the span (see Threshold).

In the hardware the lags of a pass leave the correlator one per cycle, from -16 to +18, at window
samples 28 to 62. The lag metric takes four stages: the squares and cross products, each
antenna's half powers, their sums P1 and P2 over the antennas, and m = 2 * min(P1, P2). A pair
sum m(L) + m(L - 1), with m(-17) = 0, is formed in one stage and the window
M(L - 2) = pair(L) + pair(L - 2) in the next. The strong test takes one stage, beside the sums
of both lags' metrics and cross terms in each pair. The next stage takes for each pair that sum,
its one strong lag or zero, and forms k0 and the low halves of S and X, and the last one adds the
high halves of S and X and forms the timing with its limit. M is carried alongside these three
stages, and the peak compares M or S according to the grant's cold bit. In a warm search the sign
of Re X(T) is tested in the peak's own stage and gates the comparison, so the guard adds no stage.
The windows that this stream forms for T = -18 and T = -17 at the start of each pass are not
candidates.

Threshold
---------

The window energy is E = sum over antennas and the 64 samples of the first pass of ``|y|^2``
(31 bits). With the peak's strong lags, and every product exact:

.. code-block:: text

   lag_limit  = (E * threshold * SYNC_REF_ENERGY) >> 18           (SYNC_REF_ENERGY = 942)
   pair_limit = lag_limit + (lag_limit >> 3) + (lag_limit >> 4)
   P          = sum over the peak's strong lags with 2 * m >= pair_limit of m

   hit when some strong lag of the peak has m > lag_limit, or P > pair_limit,
   and the peak has Re X > 0 (warm) or passes the angle test (cold)

SYNC_REF_ENERGY is the reference energy of both halves, 2 * sum_{n=0..12} ``|q[n]|^2`` = 2 * 471,
which takes the place of the release's 572 (the 32 samples of its two halves). The first part is
a single-lag test, since m > lag_limit says that the normalized lag metric m * 256 / (E * 942)
exceeds threshold / 1024. A flat path at 30 dB with a signal in every sample of the window reads
0.24 there on average, because the 13 samples that the correlation reads hold 375 of the 384
units of energy of one period. The largest lag of the peak is always strong, so it is the one that
decides. The second part catches two paths that split the energy. Their strong lags each reach
about 0.59 of the lag limit and together exceed 19/16 of it. The threshold is 102 (0.0996),
which is the register's reset value and the value of the tests.

In the hardware both limits are formed while the passes run, in a free-running pipeline of seven
stages, because E is final once the first pass has left the correlator and the threshold is the
grant's. The lag test comes five stages after the last window, beside the pair limit, and the
half-limit test, the pair sums of the counted lags, P and the test take one stage each. All of
them end inside the CORDIC's latency, so the hit test adds nothing to the search times of the
table in Grants and results.

We do not test S itself against one limit. Noise alone spreads its energy evenly over the four
lags of a window, so all of them are usually strong and S of noise is close to M. In the
release's model a limit on S that kept the release's rate of false hits had to sit above the 1st
percentile of S on the 8 dB channels. Counting only lags that reach half the pair limit keeps the
small lags of noise out of P, and the pair limit above the lag limit pays for the second lag that
noise can bring in.

The threshold and the pair factor were set with a float model of the search
(``scripts/acq_threshold_stats.py``, seed 2026). It follows this section without the
truncations, the lag metric, the edge lags, the windows, the strong test, the timing, the hit
test and the residual CFO included, and runs the release's search with the release's sync body
beside it on the same draws of data, channel, CFO and noise. It runs 1,600,000 noise-only
windows, and 20,000 searches per channel with random lags and CFOs of +-20 kHz. Each window holds
the guard symbol, the sync symbol and data symbols around them. A search counts as missed when it
does not hit or when its timing leaves a path outside -1 to +2. An echo is drawn with a random
phase, and the channel is scaled to unit power. What the guard symbol carries matters (Sidelobes
below), so every channel was run with a silent guard (``--guard silent``) and with random QPSK
data at the signal's level in it (``--guard data``), which is what the release's model assumed
and what the pool bench sends.

Noise alone hit as follows, against the release's 112 at its threshold of 124 on the same
windows (and 147 for the single-lag test of release 1.0 at 113):

============================ ===== ===== ===== ===== ===== =====
threshold                       96    98   100   102   104   106
============================ ===== ===== ===== ===== ===== =====
noise alone, hits              213   159   118    93    66    44
with the warm guard            119    92    71    58    39    26
============================ ===== ===== ===== ===== ===== =====

102 is the lowest threshold at which noise alone hits less often than the release, which is how
the release chose 124. Without the edge lags, 100 gave 109 hits. The warm guard takes the peak of
a noise window among the windows with Re X > 0 only, about half of them, so at 102 it hits 58
times instead of 93. The threshold is kept at 102. The searches missed:

=============================================== ========= ========= ========= ========= ========= =========
case (20,000 searches)                          guard at  guard at  guard at  guard at  silent    silent
                                                signal,   signal,   signal,   signal,   guard,    guard,
                                                100       102       104       release   102       release
=============================================== ========= ========= ========= ========= ========= =========
flat, 8 dB                                      8         8         8         0         0         0
8 dB, echo of 0 to 0.5 one or two samples late  45        51        60        15        21        9
two equal paths 1 apart, random phase, 8 dB     991       1,194     1,395     2,706     511       1,256
flat, 30 dB                                     0         0         0         0         0         0
30 dB, echo of 0 to 0.5 one or two samples late 4         4         4         0         0         0
two equal paths 1 apart, equal phase, 30 dB     1         1         1         0         0         0
two equal paths 1 apart, random phase, 30 dB    2         2         2         24        0         0
two equal paths 2 apart, equal phase, 30 dB     216       356       557       47        9         0
two equal paths 2 apart, random phase, 30 dB    30        49        79        3         5         0
two equal paths 3 apart, equal phase, 30 dB     7         7         7         0         0         0
two equal paths 3 apart, random phase, 30 dB    5         5         5         0         0         0
echo of 0.33 to 0.5 one sample late, 20 dB      5         5         5         1         0         0
echo of 0.33 to 0.5 two samples late, 20 dB     6         6         6         0         0         0
echo of 0.33 to 0.5 three samples late, 20 dB   1         1         1         1         0         1
equal paths at +16 and +17, 30 dB (2,000)       1         1         1         3         0         0
the same, null on pilot -11 (2,000)             1         1         1         23        0         0
the same, null on pilot -4 (2,000)              0         0         0         1,992     0         0
the same, null on pilot +4 (2,000)              2         2         2         1,957     0         0
the same, null on pilot +11 (2,000)             0         0         0         15        0         0
=============================================== ========= ========= ========= ========= ========= =========

The release's column is its own search at its threshold of 124 on the same draws. The 8 dB
echo, the tightest case at the top level, misses 0.26 % of its searches with the guard at the
signal's level (release 0.08 %) and 0.11 % with it silent (release 0.05 %), inside the 1 % of the
target. The misses at 30 dB and 20 dB with the guard at the signal's level are, apart from the two
equal paths two apart, searches whose peak lay on a sidelobe, all but one of them the one 16
lags early (Sidelobes). Two
equal paths two apart in equal phase are the weak case of this search. The body's correlation
two samples off is -0.27 to -0.30, so each path's lag holds only about a quarter of a single
path's metric, and with the energy of a guard at the signal's level in E the two lags fall under
the limits in 1.8 % of such searches (release 0.24 %). In random phase, as the channels of the
benches draw them, it is 0.25 % (release 0.02 %). The paths at +16 and +17, which the release
missed whenever the null fell on pilot -4 or +4, are found through the edge lags.

With the warm guard (``--warm-guard 90``) the same draws missed as below wherever a figure
changed, and every case at 20 dB and 30 dB missed exactly as without it. The runs with the guard
symbol at the signal's level were made again without the guard for this table. They do not
reproduce the guard-at-signal columns above (the flat 8 dB case missed 14 where the table has 8,
the 8 dB echo 72 where it has 51, two equal paths two apart in equal phase 365 where it has 356),
while the silent columns are reproduced exactly, so the figures here are those of the new runs.

=============================================== ========== ========== ========== ==========
case (20,000 searches, threshold 102)           silent,    silent,    guard at   guard at
                                                without    with the   signal,    signal,
                                                the guard  guard      without    with
=============================================== ========== ========== ========== ==========
flat, 8 dB                                      0          8          14         22
8 dB, echo of 0 to 0.5 one or two samples late  21         21         72         71
two equal paths 1 apart, random phase, 8 dB     511        512        1,216      1,215
=============================================== ========== ========== ========== ==========

The guard costs flat searches at the end of the CFO range, where 20 kHz turns X by 75 degrees
and the noise of 8 dB takes a few of them past a quarter turn. The 8 dB target of 99 % holds in
every case.

The same noise and channels with the pair limit at 18/16 and 20/16 of the lag limit
(``--pair-factor``, silent guard, without the edge lags) place the balance:

=================================== ================ ================ ================
pair limit, threshold               noise alone,     8 dB, echo,      two paths 2
                                    hits             missed           apart, equal
                                                                      phase, missed
=================================== ================ ================ ================
18/16, 104                          88               22               0
19/16, 100                          109              17               3
20/16, 100                          90               17               56
=================================== ================ ================ ================

18/16 needs a threshold of 104 to stay under the release's noise figure and then loses more of the
8 dB searches with an echo, while 20/16 loses two-path searches. We keep 19/16.

Where the peak lay on the path, the first path sat at -1 from the timing in every acquired search
at 30 dB and 20 dB with the guard silent. Over the flat channel at 8 dB it sat at -1 in 19,438
searches and at 0 in 562, where noise and a sidelobe raised the lag before the path to a quarter of
the window, the same 562 as the release's search on the same draws.

A cold search was run through the same model (``--cold``) over 20,000 channels per case, each
with a CFO uniform over +-20 kHz, and each channel through the hypotheses of every round. A search
counts as missed when it does not pass the hit test and the angle test, or when its timing leaves
a path outside -1 to +2. Its CFO is wrong when the hypothesis plus the angle of X over 16 samples
is more than 24 kHz from the channel's. Round 2 does not hold hypothesis 0, so it is expected to
miss most of these channels. Silent guard, peak ranked by M, missed and wrong:

========================================== ============= ============= =============
channel                                    round 0       round 1       round 2
========================================== ============= ============= =============
flat, 30 dB                                0, 0          0, 0          11,824, 0
echo of 0 to 0.5 one or two samples late,  0, 0          0, 0          11,987, 1
30 dB
two equal paths 1 apart, random phase,     0, 0          0, 0          12,118, 2
30 dB
flat, 8 dB                                 31, 1         0, 1          12,047, 22
echo, 8 dB                                 52, 1         10, 0         12,153, 36
two equal paths 1 apart, random phase,     687, 3        544, 3        13,824, 78
8 dB
========================================== ============= ============= =============

The release's search on the same channels missed none in rounds 0 and 1 at 30 dB, 0 and 1, 10
and 6, and 1,254 and 1,255 at 8 dB, with no wrong CFO in rounds 0 and 1 and 0 to 10 wrong in
round 2. Ranked by S instead of M, the new search missed 147 of the 30 dB echo searches in round
0, as the release's did (76), so cold searches keep M. The wrong integer CFOs are the aliasing of
the Cold schedule. The misses of round 0 at 8 dB that the release does not have are searches in
which hypothesis -1 or +1 had the larger M and then failed the angle test. Its energy lies on the
odd bins, which the reference does not hold, but 13 samples do not reject them the way a whole
16-sample period would.

Noise alone, run through the three passes of round 0 in 1,600,000 windows and ranked by M, hit
161 times, against 248 for the release's search on the same windows.

The pool bench measures the same rule bit-exact at rates it can resolve, as the Verification
subsection says.

Sidelobes
---------

Because the sync symbol repeats its 16-sample period, every path has a sidelobe 16 lags on either
side. At lag L0 - 16 the second half of the lag is the path's own C1(L0) and the first half reads
the last 8 samples of the guard symbol and the first 5 of the sync prefix. At lag L0 + 16 the
first half is the path's C2(L0) and the second reads the start of data symbol 0. With the sum of
both halves as the lag metric each sidelobe holds about half of the path's metric. Taking twice
the weaker half keeps each sidelobe at its partial correlation. With a silent guard the lag 16
early holds 0.14 of the path's metric noise-free, from the 5 prefix samples, and the lag 16 late
a random share of mean about 0.08. A sidelobe can still win when that share happens to be large
and noise lowers the path's own lags, and a guard at the signal's level adds a random share to
the early sidelobe as well. A sidelobe peak that hits gives a timing 16 samples off, and the
search counts as missed.

A warm search has the link's carried CFO taken off before it correlates, so the residual w that
it meets is small, and every window of a path has its cross term X at the angle 16 w (Residual
CFO). At the lag 16 late, C1 is the path's own C2 but C2 reads data symbol 0, so X takes a random
angle. A warm search therefore ranks only the windows with Re X(T) > 0 (Window sum and timing).
This passes every residual up to a quarter turn over the 16 samples, 24 kHz, and turns away
about half of the late sidelobes. A sidelobe window that is turned away no longer hides the
path's own windows 16 lags earlier, which then win. For example, the warm search that took the
sidelobe in ``top_track_gain`` (link 16 hop 37117, a path at 0 with a 0.5 echo one sample late
at 15 dB) read a residual of -29 kHz there, about 109 degrees, and with the guard that line
passes.

The guard does not reach the early sidelobe. Its C2 is the path's own C1, and its C1 reads the
last 8 samples of the guard symbol and 5 samples of the sync prefix, which correlate with q at
the path's phase. When the guard symbol carries a signal, the early sidelobe outranks the path
only when the guard's share happens to add to the prefix's share, so the windows that win have X
close to the path's angle. In the model the guard turned away 1 of 46 such hits. With a silent
guard the early sidelobe holds 0.14 of the path and hit in none of the searches below.

Peaks on a sidelobe in the float model at threshold 102, 20,000 searches each with CFOs of
+-20 kHz and no carried CFO, without and with the warm guard (those that hit in parentheses):

=============================================== =========== =========== ========== ==========
case                                            16 early,   16 late,    16 early,  16 late,
                                                guard at    guard at    silent     silent
                                                signal      signal      guard      guard
=============================================== =========== =========== ========== ==========
flat, 8 dB, without the guard                   13 (13)     0           0          0
with the guard                                  15 (13)     3 (0)       2 (0)      3 (0)
8 dB, echo of 0 to 0.5 one or two samples late, 29 (24)     5 (3)       0          5 (3)
without the guard
with the guard                                  30 (24)     3 (0)       1 (0)      3 (0)
two equal paths 1 apart, random phase, 8 dB,    64 (46)     13 (8)      1 (0)      13 (8)
without the guard
with the guard                                  63 (45)     9 (5)       1 (0)      9 (5)
every case at 30 dB or 20 dB, with and without  at most 7   0           0          0
                                                (7)
=============================================== =========== =========== ========== ==========

A sidelobe peak that does not hit is a miss like any other. The release's search, whose
two halves differ, has no such sidelobes. It peaked near 16 lags off in at most 10 of the same
searches and hit on one of them.

Sidelobes therefore still win at 8 dB, and the architecture's condition that they never win is
not met. With a silent guard the late sidelobe hits 0 and 5 of the 20,000 searches over the echo
and the two paths (3 and 8 without the warm guard). With the guard symbol at the signal's level
the early sidelobe hits 13, 24 and 45, as it did without the warm guard. Both are inside the misses of the
Threshold subsection, and the 8 dB target of 99 % holds with them. The top-level testbench puts
noise at the signal's level into the guard of half its hops and leaves the others silent.

A tighter guard should turn away more of the late sidelobes (three in four for Re X > ``|Im X|``,
against one in two), but it needs the warm residual well inside its angle. With the warm CFO drawn
over +-4 kHz instead (``--warm-cfo 4000``, silent guard), the late sidelobe hit 3 and 6 times over
the 8 dB echo and two paths without a guard, 1 and 2 times with Re X > 0, 1 and 2 times with Re X >
``|Im X|`` (45 degrees, 12 kHz), and 1 and 0 times with Re X > 2 ``|Im X|`` (27 degrees, 7 kHz),
which then missed 70 of the flat 8 dB searches against none. These counts are too small to tell the
first two guards apart. On the top level the 45-degree guard lost 46, 44 and 50 of about 264 warm
searches per channel of ``top_acq_cfo_8db`` (flat, echo and two equal paths, a cold restart every
fourth hop), where the search without a guard and with Re X > 0 lost 0, 0 and 11. The warm searches
of that line meet residuals past 12 kHz far more often than the noise of one 8 dB estimate would
give, so we keep the quarter turn. The warm ranges of the pool bench and of the model, CFOs of
+-20 kHz with no carried CFO, also stay inside it.

A cold search has no guard. Its residual is only known to lie within half a subcarrier of some
hypothesis, and the angle test on its peak passes up to 36 kHz (Residual CFO), so a quarter turn
would turn away right hypotheses. Its sidelobes are left to that angle test. Making the angle
test itself a guard, so that a cold window failing it ranks as zero (``--cold --cold-guard``),
removed most misses of round 0 at 8 dB (flat 31 to 0, echo 52 to 12, two paths 687 to 602 of
20,000) but raised the wrong integer CFOs of round 2, whose hypothesis two subcarriers off then
wins more often, from 0 to 2 to 88 to 1,163 at 30 dB and from 22 to 78 to 221 to 318 at 8 dB.
Noise alone hit 164 times in round 0 against 161. A wrong CFO is worse than a miss, so cold
searches keep the rule without a guard.

The same model with the sum P1 + P2 as the lag metric (``--lag-metric sum``, without the edge
lags, at 126, its own lowest threshold under the release's noise figure) shows what the minimum
buys. Searches missed of 20,000 (2,000 for the paths at +16 and +17), with the guard silent and
at the signal's level:

=============================================== ============= =============
case                                            sum           2 * min, with
                                                              the edge lags
=============================================== ============= =============
flat, 8 dB                                      17 and 42     0 and 8
8 dB, echo of 0 to 0.5 one or two samples late  73 and 174    21 and 51
30 dB, the same echo                            12 and 37     0 and 4
two equal paths 2 apart, equal phase, 30 dB     2,771 and     9 and 356
                                                7,672
echo of 0.33 to 0.5 one sample late, 20 dB      41 and 122    0 and 5
equal paths at +16 and +17, 30 dB               2,000 and     0 and 1
                                                1,936
=============================================== ============= =============

With the sum, most of these misses are peaks on a sidelobe, and every search over the paths at
+16 and +17 with a silent guard hit on the sidelobe 16 early. With the minimum but without the
edge lags, those paths missed 0 and 145 at threshold 100.

Residual CFO
------------

The phase of the peak's cross term X is the CFO left after derotation, accumulated over the 16
samples between the two halves. At every lag where C2(L) = exp(j 16 w) C1(L) holds,

.. code-block:: text

   x(L) = C2(L) * conj(C1(L)) = exp(j 16 w) * |C1(L)|^2

so every strong lag, every path and every antenna adds to X at exactly the angle 16 w, weighted
by its own power. Nothing in the channel can turn X. The release's body had two different halves,
and a second path leaked into each half through that half's own partial correlation, which turned
X by an angle that depended on the paths' relative phase (about 1 kHz either way over two equal
paths). The same quantized q serves both halves, so the 4-bit reference adds no angle of its own
either, and the distance is exactly 16 samples at every CFO. The release's angle bias
(SYNC_ANGLE_BIAS, -115) and centroid distance (D = 13.98 samples) become 0 and 16.

Both parts of X are shifted right arithmetically by the smallest n (0 to 17) that brings both
into 18 bits, and the shared CORDIC (IN_W = 18) gives the angle a in units of 2 pi / 2^16. The
scaling keeps the release's form, with the constants of the table:

.. code-block:: text

   residual_inc = ((a - SYNC_ANGLE_BIAS) * SYNC_CFO_SCALE + 2^9) >>> 10     (24 bits, 2 pi / 2^24 per sample)

=================== ======================= ===============================================
constant            value                   meaning
=================== ======================= ===============================================
``SYNC_ANGLE_BIAS`` 0, signed 16 bits       angle of C2 * conj(C1) for the unquantized body
                                            x at zero CFO, in units of 2 pi / 2^16, rounded
                                            to the nearest integer
``SYNC_CFO_SCALE``  16384, signed 16 bits   2^18 / 16, the distance between the halves
=================== ======================= ===============================================

``scripts/gen_sync_table.py`` computes both constants from the body, as it did for the release,
and finds an angle of 0 and a weight-centroid distance of 16.00000 samples. With these values
the formula is residual_inc = 16 a exactly. The product a * 16384 lies in -536,870,912 to
+536,854,528, and the result in -524,288 to +524,272 (about -48.0 to +48.0 kHz), so its low 24
bits hold it as a signed value. One step of a is 1.46 Hz.

In the float model of the Threshold subsection a noise-free search leaves no error at all, on a
flat channel, on the testbench's ordinary echo and on two equal paths, for every CFO of
+-20 kHz, warm and cold. The release's estimator on the same channels left up to 30 Hz on a flat
channel from the curvature of its angle, and several hundred hertz over multipath (table below).
In the hardware only the CORDIC and the truncations of C and X remain, which the pool bench
measures (Verification).

The residual CFO of the acquired searches in the float model of the Threshold subsection (silent
guard, 20,000 searches per channel, CFO uniform over +-20 kHz, cold searches in round 0, rms,
mean and worst in Hz), beside the release's estimator on the same draws:

================================ ======================== ==========================
channel                          this search              release
================================ ======================== ==========================
warm, flat, 30 dB                124.8, -1.1, -521        140.4, +2.6, +534
warm, echo of 0 to 0.5 one or    129.2, +0.4, +516        725.4, -5.0, -4,113
two samples late, 30 dB
warm, two equal paths 1 apart,   128.1, -1.3, -506        1,464.0, +10.0, -4,794
random phase, 30 dB
cold, flat, 30 dB                125.1, -0.0, +581        141.1, +5.0, +619
cold, echo, 30 dB                129.4, +0.7, +541        712.0, +1.2, -3,925
cold, two equal paths, 30 dB     126.8, +1.1, +557        1,479.6, -37.4, -6,109
warm, flat, 8 dB                 1,573.9, +16.8, +6,290   1,757.9, +11.5, -6,901
warm, echo, 8 dB                 1,641.0, +6.4, -7,273    1,986.3, -3.1, +8,690
warm, two equal paths, 8 dB      1,584.4, -1.6, +7,235    2,286.3, +15.1, -10,203
cold, flat, 8 dB                 1,568.1, -3.4, -6,381    1,780.5, +9.6, -6,977
cold, echo, 8 dB                 1,646.7, -4.2, -8,029    1,984.0, +3.1, -8,790
cold, two equal paths, 8 dB      1,588.6, +8.9, -7,578    2,336.3, -15.3, -12,071
noise-free, every channel above  0.0 in every search, to    flat 8.5, +3.4, +29;
and every case of the Threshold  the 0.1 Hz printed         echo 710.9, +0.9, -4,047;
subsection, warm and cold                                 two paths 1,457.3, +16.9,
                                                          -4,659
================================ ======================== ==========================

At 30 dB the noise alone leaves about 125 Hz rms. At 8 dB the estimate adds about 1.57 kHz rms
of noise on a flat channel, 10 % less than the release's 1.76 kHz. The halves are shorter (13
samples instead of 16), which raises the angle's noise by about sqrt(16/13), but the angle is
divided by 16 samples instead of 13.98.

A warm hit has Re X > 0 at its peak (the warm guard), so the residual it reports lies within a
quarter turn over the 16 samples, +-24 kHz. At a residual of 24 kHz or more the path's own windows
fail the guard, noise aside. A cold hit needs ``|a| <= 24576`` instead, three quarters of a half
turn, tested on the CORDIC angle a of the peak's X before the bias is taken off. Every hypothesis is
searched with the same windows, strong lags and M, and the peak is taken over all of them before the
hit test and the angle test. A hypothesis one subcarrier from the true offset turns X by exactly a
half turn, so it fails the angle test, and the search reports a miss instead of a wrong integer CFO.
A hypothesis two subcarriers off turns X by a whole turn, which the angle cannot see (Cold
schedule).

The angle test passes a residual of up to 36 kHz (24576 of 2^16 of a turn over 16 samples), so
for a CFO more than 12 kHz from the nearest hypothesis the neighbouring one passes it as well.
A cold hit may take either of them. At +20 kHz their M differ by only about 6 %, so the data
symbol after the sync can decide, and a noise-free search there can hit on hypothesis +1 with a
residual of -28 kHz. Only the total CFO, the hypothesis plus the residual, is the meaning of a
cold result, and both choices give the same total CFO.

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

The equal-halves body has one cost in the choice of the integer CFO. A hypothesis two
subcarriers from the true offset maps the even bins onto even bins, and it turns X by
16 * 2 * 2 pi / 32, a whole turn, so its angle is that of the fractional CFO alone and the angle
test cannot reject it. Only the correlation tells it apart. The sync values were chosen for this
(numerology section): moved by two subcarriers, the body's 13-sample correlation with q stays at
or under 0.41 of the peak in amplitude at every lag and for any fractional CFO up to 0.42 of a
subcarrier, which is 0.17 of the peak's metric. A hypothesis one subcarrier off puts the energy
on the odd bins and turns X by a half turn, which the angle test rejects as in the release.

Rounds 0 and 1 hold hypothesis 0, the nearest for every CFO within +-20 kHz, and in the float
model of the Threshold subsection they took a wrong integer CFO in none of the 60,000 searches of
each round at 30 dB and in 0 to 3 of 20,000 per channel at 8 dB. Round 2 holds -1, +1 and -2
only, so a channel near 0 Hz can hit on -2 and report a CFO two subcarriers low. That happened in
0 to 2 of 20,000 searches per channel at 30 dB and in 22 to 78 at 8 dB, where the release's
search took 0 to 10, since its bin values correlate poorly with themselves moved by two
subcarriers.

Result
------

================= ===================================================================
field             value
================= ===================================================================
link, epoch, hop  from the grant
freq, cold        from the grant
hit               the threshold test, with the warm guard or the cold angle test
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
whose first path is not at -1. Every miss is printed, and the bench runs at threshold 102.

Noise-only windows hold noise at the signal's own level (700 rms per sample) and nothing else,
which lets the 16-bit metric field resolve the peak. A false hit is any hit on such a window. The
limits are what the release's single-lag search gave at its threshold of 113 over seeds 1 to 3,
no false hit in 6,000 warm windows, one in 3,000 cold windows and none in 1,500 windows of the
diversity build, except that a run may have one warm false hit in its 2,000 windows. At release
1.1's own warm rate, 5 in the 100,000 paired windows below, a limit of none fails about one run
in ten by chance and a limit of one about one run in 200.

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
rounds 0, 1 and 2                               hit with the                  104 to 124 of 300
                                                CFO more than                 in round 2, no
                                                10 kHz off                    wrong CFO
two equal paths at -16 and -15, 30 dB, 50       99 %           \-             50 of 50
searches
two equal paths at +16 and +17, 30 dB, 50       no hit with a  \-             50 of 50 in every
searches                                        path outside                  seed
                                                -1 to +2
noise alone, 2,000 warm searches                at most one    none           none
noise alone, 1,000 cold searches                at most one    one            none
noise alone, 500 warm searches, diversity       no false hit   none           none
lags -16, 0, +16 and CFO +-20 kHz at 20 dB      all            all            all
noise-free, CFO -20, -7, 0, +7 and +20 kHz,     total CFO      -16 to +26 Hz  -5 to +8 Hz
warm and cold (round 0)                         within 500 Hz,
                                                cold
                                                hypothesis
                                                within one of
                                                the nearest
noise-free, 41 CFOs evenly from -20 to +20 kHz, mean total CFO +3.0 Hz warm,  -1.1 to +1.1 Hz
warm and cold (round 0)                         error within   +3.2 Hz cold   warm, -0.3 to
                                                30 Hz                         +0.9 Hz cold
noise-free, 41 CFOs on each of the flat, echo   mean within    \-             mean -1.0 to
and two-equal-path channels, warm and cold      10 Hz, every                  +0.9 Hz, worst
                                                error within                  11.7 Hz
                                                50 Hz
the same channels at 30 dB, 200 searches each   rms within     \-             flat 122 to 133,
                                                300 Hz                        echo 118 to 127,
                                                                              two paths 93 to
                                                                              97 Hz
sidelobe planted 16 lags late, and 16 lags      all, and the   \-             20 of 20 each, and
early, 30 dB, CFO +-3 kHz, 20 searches each     model without                 20 of 20 each on
                                                the guard hits                the sidelobe
                                                the sidelobe                  without the guard,
                                                in all                        every seed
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
search time, warm and cold                      110 to 113,    106, 233       110 to 111, 238
                                                238 to 241
results against the reference model             all equal      \-             all 8,571 in
                                                                              every seed
grant in the first ready cycle after a reset    acquired       acquired       acquired
=============================================== ============== ============== =================

acq_pool passes on all four runs. The planted sidelobes are built so that the sidelobe's lag
metric is 2 \|C\|^2 against the path's 1.125 \|C\|^2. The 13 samples that the sidelobe's other half
reads (data symbol 0 for the late one, the end of the guard symbol and the start of the sync
prefix for the early one) carry a negated copy of the samples that its shared half reads, and the
path's own half on that side is faded to 0.75. The sidelobe's cross term then lies half a turn
from the path's, and the bench checks with the reference model, its guard turned off, that the
search would otherwise have hit the sidelobe. In
seed 2 the noise-free cold search at +20 kHz hits on hypothesis +1 with the total CFO 8 Hz off,
which the angle test allows (Residual CFO). The cold searches with an echo are counted per round,
as misses, as hits on an integer CFO other than the nearest and as hits whose CFO is more than
10 kHz off. Rounds 0 and 1 hold hypothesis 0, which is the nearest for every CFO of the case, and
neither missed in any seed. Round 2 does not hold it, so more than half of its searches miss as
the Threshold subsection expects, and every hit of round 2 came from another hypothesis with the
total CFO right. In round 0, 11, 7 and 10 searches of seeds 1 to 3 hit on hypothesis -1 or +1
with the total CFO right. The bench's draws after the planted sidelobes differ from those of the
search without the guard, so the noise rows, round 2 and the spread below are other windows than
before.

In every acquired search of the bench the first path sat at -1 from the timing, the flat channel
at 8 dB included. The Threshold subsection expects the lag before the path to become strong in
about 3 % of those searches, so the bench's noise may raise that lag less often than the float
model's. The release's search times are those of its own table (106 to 109 and 233 to 236).

A few thousand noise windows cannot resolve false-hit rates near 1e-4, so the bench's noise rows
were also run at large counts on the same draws beside release 1.1's RTL, model and bench, with
only the bench's noise plusargs added to the release (``make -j 2 -f
dv/unit/acq_pool/noise_rates.mk RELEASE_TREE=<release checkout>``, seed 1, noise seed 1000). The
window checksums of both runs were equal in every group, and every result equaled its own model's.

=================================== ============ ============ ============================
noise-only windows                  this search  without the  release 1.1 (threshold 124)
                                                 warm guard
=================================== ============ ============ ============================
100,000 warm, single build          1            2            5
50,000 cold, single build           6            6            4
25,000 warm, diversity build        0            0            0
=================================== ============ ============ ============================

The column without the warm guard is the same measurement on the search before the guard, and
the release was run again beside the guarded search with the same counts. The warm count is below
the release's, which is why the bench allows one warm hit per run. The guard takes the warm peak
among the windows with Re X > 0 only, about half of them on noise, so it also lowers the warm
false hits. The cold count is above the release's in this run, so the target that noise hits no more often than
in the release is not shown for cold searches at this size, and the bench's cold limit is kept
as it is. A later run of 50,000 more cold windows (noise seed 2000) gave 2 against the release's
12, so 8 against 16 over the two runs.

The bench also prints the normalized strong-lag metric S * 256 / (E * 942) at the peak, taken
from the 16-bit metric field and the bench's own window energy, against threshold / 1024 = 0.0996.
It is given here for comparison with the release, whose single-lag metric at the peak had a mean
of 0.213 at 8 dB and 0.046 on warm noise. Noise alone passes 0.0996 in S in a few windows (2 of
2,000 warm and 9 of 1,000 cold in seed 1), and it is the lag and pair limits that keep most of
them out.

=========================================== ========== ======= =========================
seed 1                                      searches   mean    spread
=========================================== ========== ======= =========================
8 dB, flat, single build                    2,000      0.225   min 0.139, 1st
                                                               percentile 0.152
8 dB, flat, diversity build                 200        0.229   min 0.153
noise alone, warm, single build             2,000      0.042   99th percentile 0.080,
                                                               max 0.106
noise alone, cold, single build             1,000      0.054   max 0.125
=========================================== ========== ======= =========================

``top_acq_multipath`` (single build, every link for 8 hops) and ``top_acq_multipath_div``
(diversity build, every link for 15 hops) give every hop the channel of the pilot-null test, two
paths of amplitude 1 and 0.99 one sample apart with a pilot in the null, at 30 dB and threshold
102. Offsets are drawn per hop from -16 to +16 and CFOs per link within +-20 kHz. Every packet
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
hops acquired, single build (top_acq_multipath)  99 %     197 of 256        256 of 256
                                                          (77.0 %)          (100 %)
the same, both paths inside the search span      \-       186 of 244        244 of 244
hops acquired, diversity build                   99 %     190 of 240        240 of 240
(top_acq_multipath_div)                                   (79.2 %)          (100 %)
the same, both paths inside the search span      \-       180 of 228        228 of 228
cold hits on a wrong subcarrier                  none     none              none
worst CFO left by a hit, single and diversity    \-       -4,312 and        -338 and
                                                          -2,525 Hz         +198 Hz
acquired hops whose data symbols 0 to 2 are more none     125 of 197 and    55 of 256 and
than 1 dB worse than 3 to 13, single and                  122 of 190        72 of 240
diversity (L1)
================================================ ======== ================= =================

Both lines fail, on the L1 check alone, with 227 of 256 (88.67 %) and 210 of 240 (87.50 %) of the
acquired hops within 2 dB, where 99 % is required. The hops at +16 whose second path at +17 lies
past the span, which the release missed with the null on pilot -4 or +4, are all found through the
edge lags. The worst cold hits leave -176 and -118 Hz.

On the release the L1 failures followed the CFO that the search left, because tracking removes it
only over the first symbols. The equal-halves search leaves under 300 Hz on every hop but one of
the single build, so the CFO no longer explains them. Of those hops 55 of 255 and 72 of 240 are
more than 1 dB worse, and symbols 8 to 10 of the same hops, against the other later symbols, are
more than 1 dB worse on 49 and 59. The spread is the channel's and not a start-up effect of the
design. In the
float receiver model (``scripts/float_evm_check.py --channel pilot-null --links 16 --mod mixed
--seed 7 --threshold 102``, 16 links of 8 hops, with the equal-halves search, which leaves 93 Hz
rms) the mean EVM of the 14 data symbols over all hops spans -22.43 to -21.55 dB with no trend,
symbols 0 to 2 included, and any group of three symbols spreads against the rest of the hop as
much as symbols 0 to 2 do:

========================================== ======== =========== ============ =========
symbols compared, single build             mean     standard    within 2 dB  worst
                                                    deviation
========================================== ======== =========== ============ =========
0 to 2 against 3 to 13 (the L1 check)      -0.24 dB 1.94 dB     116 of 128   +5.17 dB
3 to 5 against 6 to 13                     -0.09 dB 2.00 dB     110 of 128   +5.97 dB
6 to 8 against 3 to 5 and 9 to 13          -0.14 dB 1.92 dB     112 of 128   +4.90 dB
========================================== ======== =========== ============ =========

The diversity build gives the same picture (``--antennas 2 --seed 8``: 0 to 2 against 3 to 13
+0.11 dB, standard deviation 1.96 dB, 105 of 128 within 2 dB). With a pilot in a deep null, every symbol's own channel
estimate carries that pilot's noise into every bin, and the EVM of three symbols varies by about
2 dB wherever they are taken. Over the testbench's ordinary echo (``--channel echo``) the same spread is 1.1 to 1.3 dB.
The 1 dB limit was kept for this release.

The 8 dB target is measured at the top level by ``top_acq_8db`` (every link for 63 hops, offsets
+-16, CFO +-20 kHz, the testbench's echo of up to 0.5 one or two samples late), which runs with
the model so that the testbench can follow the timing the search reports. It acquired 2,015 of
2,016 hops (99.95 %) at threshold 102, and release 1.1's search 2,016 at 124. The window-sum
search that release 1.1 replaced gave 1,987 (98.56 %) at its threshold of 107, and release 1.0
2,016 at 113.
