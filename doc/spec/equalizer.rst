Pilot estimation and equalization
=================================

The equalizer takes each antenna symbol from the FFT as twelve raw estimation bins, a block
exponent with the job descriptor, and twenty data bins. From the null bins it estimates the
noise, from the four pilots it estimates the channel, and it equalizes every data bin with a
one-tap MMSE weight. Its output to the demapper is

.. math::

   z = \frac{\sum_a H_a^* Y_a / s^2_a}{\sum_a |H_a|^2 / s^2_a + 1}, \qquad
   \mathrm{csi} = \sum_a |H_a|^2 / s^2_a

with transmitted pilots and data at unit power and s2_a the noise variance per bin of antenna
a. It also sends tracking a common-phase correlation per job and link statistics a pilot SNR.
With erasure on for a link, it marks the bins and symbols it sees hit by interference, and the
demapper sends their LLRs as zero (see the erasure below).

The unit top is blx_equalizer. Inside it, blx_chan_est handles one antenna symbol at a time
(capture, per-stream state, per-bin terms, CPE and SNR), blx_combiner adds antennas A and B in
the diversity build, blx_mmse divides and formats the result, and blx_eq_decision takes the hard
decision and the bin test beside the division. blx_eq_track keeps the decision-directed channel
of each stream, which the bin path blends with the pilot interpolation (channel tracking
section). The path never stalls, and a
new antenna symbol can start every 32 cycles.

Ports
-----

==================== === ============= ==================================================
port                 dir type          meaning
==================== === ============= ==================================================
init_busy            in  1             context clear running, no beats arrive
init_clear_valid     in  1             clear the state of stream init_clear_index
init_clear_index     in  5             stream to clear
fft_est_valid        in  1             null or pilot bin
fft_est_antenna      in  1             antenna of the bin (checked only)
fft_est_bin          in  blx_raw_bin_t bin k and raw Y[k], 18-bit integers
fft_exp_valid        in  1             exponent beat
fft_exp_antenna      in  1             antenna of the symbol
fft_exp              in  3             block exponent E
fft_exp_job          in  blx_fft_job_t descriptor of the job
fft_data_valid       in  1             data bin
fft_data_antenna     in  1             antenna of the bin (checked only)
fft_data_bin         in  blx_bin_t     16-bit mantissas m, value m 2^E
est_trk_cpe_valid    out 1             one per job
est_trk_cpe          out blx_cpe_t     pilot correlation, normalized to 16 bits, burst
est_stats_valid      out 1             one per job that is not lost
est_stats_link       out 5             link
est_stats_snr        out 16            pilot SNR, unsigned Q10.6
eq_stats_erase_valid out 1             one per job that is not lost, after its last equalized bin
eq_stats_erase_link  out 5             link
eq_stats_erase_bins  out 5             bins erased by the bin test (0 on a burst)
eq_stats_erase_burst out 1             the job was judged a burst
mmse_demap_valid     out 1             equalized bin
mmse_demap_first     out 1             on data bin j = 0
mmse_demap_last      out 1             on data bin j = 19
mmse_demap_hdr       out blx_sym_hdr_t link, epoch, hop, symbol, mod16, acq_miss
mmse_demap_bin       out blx_eq_bin_t  z in signed Q3.12, csi in unsigned Q10.6, erased
==================== === ============= ==================================================

The stream of a symbol is its link in the single build, and 2 link + antenna in the
diversity build.

Input order and output timing
-----------------------------

Every antenna symbol sends its 12 estimation beats in any order and with any gaps, then its
exponent beat, then its 20 data beats in data bin order on consecutive cycles. The unit relies
on the following, and its checker asserts each rule:

- a symbol closes on its twelfth estimation beat, and its exponent beat comes in that cycle or
  later, before the next symbol closes,
- the next symbol's estimation beats may start before this symbol's exponent beat or in the
  same cycle,
- exponent beats are at least 32 cycles apart,
- the first data beat comes 1 to 13 cycles after the exponent beat, and no data beat shares a
  cycle with an exponent beat,
- in the diversity build, antenna A and then antenna B of the same job arrive,
- the first exponent beat of a link's next job comes at least 128 cycles after the last exponent
  beat of its previous job, so that channel tracking has written the link's state,
- nothing arrives while init_busy is high.

At the top level a link's next job starts only after its previous job has left the demapper, so
the rule on a link's jobs always holds there.

Counted from the exponent beat of the job's last antenna (antenna B in the diversity build),
the outputs come at fixed times. The FFT sends the first data beat two cycles after the
exponent beat, which puts the last data beat at +21.

=============================== ================== ==================
output                          single build       diversity build
=============================== ================== ==================
est_trk_cpe_valid               +24                +24
est_stats_valid                 +26                +26
last equalized bin              +52                +55
eq_stats_erase_valid            +53                +56
last data beat to last bin      31 cycles          34 cycles
=============================== ================== ==================

The equalized bins of a symbol leave on 20 consecutive cycles, and a job's four outputs leave
in job order. The erasure adds no cycle, because the decision runs beside the division. The blend
of channel tracking adds two cycles between the interpolation and the weight, with tracking on or
off.

Number formats
--------------

We round half up, written rnd(x) = floor(x + 1/2), and >>> is an arithmetic shift to the right
(rounding towards minus infinity). sat_n(x) clamps x to the range of an n-bit signed number.
All values below are integers unless a format is named.

Raw bins are in the FFT's own units, Y[k] = sum y[n] exp(-j 2 pi k n / 32) without scaling.
A data bin is worth m 2^E in the same units. The estimation bins carry no exponent, so the noise
estimate and the stored pilots are kept in raw units and need no realignment when E changes from
one symbol to the next. E only enters through the data bins.

Noise estimate
--------------

For each antenna symbol the null power sum is

.. math::

   S = \sum_{k \in \{-16,-15,-14,-13,0,13,14,15\}} (\mathrm{Re}\,Y[k])^2 + (\mathrm{Im}\,Y[k])^2

which fits 39 bits. Each stream keeps a running estimate N (39 bits) and a symbol count c
(4 bits). A job restarts the estimate when first_of_hop is set, and when the burst judgement
takes its symbol as a new noise level (see the erasure below, never with erasure off). On a
restart, c' = 1 and N' = S. Otherwise c' = min(c + 1, 15) and

.. math::

   N' = N + ((S - N) \ggg w), \qquad w = 0, 1, 2, 3 \text{ for } c' = 1, 2..3, 4..7, \ge 8

so the first two symbols of a hop give their plain mean and later ones a one-pole average. N'
and c' are stored, except on a burst symbol, which stores N and c unchanged. The value used for
the symbol is N_f = max(N', 64), on a burst symbol too. The floor of 64 (8 per
null bin) keeps the reciprocal bounded when the nulls are empty. The noise variance per bin is
s2 = N_f / 8.

The reciprocal of N_f is taken once per symbol (see the reciprocal below), giving a mantissa
y_n and a position L_n with 1/N_f = y_n 2^-(15 + L_n).

Pilots and smoothing
--------------------

The pilots are at bins -11, -4, 4 and 11 with values +1, +1, +1 and -1, so the LS value of a
pilot is its raw bin, negated at bin 11 (19 bits). Each stream stores two values per pilot: the
reference R_p that the interpolation uses (20-bit signed components), and the previous symbol's
own LS value L_p (19-bit signed components), which is the reference of the common phase. Each
link also keeps the common phase step U of its last job (see the step below).

Between two symbols of a hop the reference can be off in two ways. When shift_step is +1 or -1
and first_of_hop is clear, the window has moved by one sample, which turns bin k by
exp(+-j 2 pi k / 32). And a residual frequency error turns every bin by a common phase step,
which the smoothing would otherwise average as if it were noise, so the smoothed pilots would
lag the turn. The previous symbol's LS values are turned for the window move only, because the
common phase correlation measures the step against them:

.. math::

   L'_p = \mathrm{sat}_{20}\big((L_p (C_p \pm j S_p) + 2^{13}(1 + j)) \ggg 14\big)

per component, with C_p = rnd(2^14 cos(2 pi k_p / 32)) and S_p = rnd(2^14 sin(2 pi k_p / 32))
from the generated table, and the sign of S_p that of shift_step. Otherwise L'_p = L_p. When
the stream's seeded bit is clear, L'_p = 0 instead, because the stored L_p then belongs to an
earlier hop or to nothing (see the erasure below).

The reference is turned by the window move and the link's stored step together. First the turn
of each pilot is formed from U (signed, 16 bits each, 14 fraction bits):

.. math::

   V_p = \big((U (C_p \pm j S_p) + 2^{13}(1 + j)) \ggg 14\big)

per component when the window has moved, with the sign as above, and V_p = U otherwise. V_p
fits 16 bits signed. Then

.. math::

   R'_p = \mathrm{sat}_{20}\big((R_p V_p + 2^{13}(1 + j)) \ggg 14\big)

per component. With U = (16384, 0) and no window move this leaves R_p unchanged.

A job follows its predecessor when first_of_hop is clear, its symbol index is one more than
that of the link's last job, and the link's last job was not a burst. A dropped symbol and a
burst symbol therefore break the chain in the same way. The stored step is usable when
it is steady (see below) and the job follows its predecessor. With smoothing (cfg.smooth_en set)
and a usable step the new reference is

.. math::

   P_p = R'_p + ((LS_p - R'_p) \ggg \mathrm{cfg.smooth\_shift})

per component, and otherwise P_p = LS_p. P_p is stored as the stream's new R_p and LS_p as its
new L_p. A burst symbol equalizes with its own P_p in the same way, but stores R_p unchanged and
L'_p as its L_p, so the next job measures its phase against the last clean symbol, turned by
every window move since. L'_p is stored in 19 bits, which hold it exactly, because a turn by a
unit phasor keeps each component of a 19-bit LS value below 2^18 in magnitude and a stream
turns a stored L_p at most three times in a row. A shift of 0 means no smoothing at all. For example, with smooth_shift = 2 each new LS
value moves the estimate a quarter of the way, and every value of the 3-bit field from 0 to 7 is
valid. Note that the first three data symbols of a hop are never blended, because no steady
step is known yet. After a dropped symbol, the next three jobs of the link are not blended
either. The first does not follow its predecessor, so its step is invalid. The second finds that
invalid step stored, and the third finds the second's step, which had no valid step to be
compared with and so is not steady.

Common phase step
-----------------

The step of a job is taken from its common phase correlation as sent to tracking, (corr_re,
corr_im) in 16 bits after normalization and after the antennas are added (see the common phase
below). Its magnitude m is ``out_mag`` of the shared CORDIC vectoring block with IN_W = 16,
ANGLE_W = 16 and STAGES = 14 for (corr_re, corr_im), 17 bits unsigned. The step is valid when
the job follows its predecessor and m >= 4096. Then, with y_m and L_m the reciprocal of m (see
the reciprocal below),

.. math::

   U = (\mathrm{corr} \; y_m + 2^{L_m}(1 + j)) \ggg (L_m + 1)

per component, which is corr / m in 14 fraction bits and fits 16 bits signed. An invalid step is
stored as U = (16384, 0).

A valid step is steady when the link's stored step is valid too and the two agree in angle to
within about 3 degrees. With U the new step and U_s the stored one,

.. math::

   D = (\mathrm{Re}\,U \; \mathrm{Re}\,U_s + \mathrm{Im}\,U \; \mathrm{Im}\,U_s) \ggg 14

(an arithmetic shift of the exact 33-bit sum), and the new step is steady when it is valid, the
stored step is valid, and D >= 16362, which is rnd(2^14 cos 3 degrees). The stored step here is
the one of the job's predecessor, because a valid step needs a job that follows its predecessor.
An invalid step is never steady. The gate keeps the smoothing off while tracking's phase loop
pulls in, when the step changes from symbol to symbol and the last one no longer predicts the
next (for example after a cold search that leaves a residual frequency error). Smoothing then
starts again once the step has settled, and a steady turn of any size is still followed.

Each link stores U, its valid bit, its steady bit, the job's symbol index, whether the job
was a burst and the CORDIC's angle of the correlation, which channel tracking predicts its turn
from, 55 bits in flops.
In the diversity build both antennas of a job read the step of the link's previous job and the
new step is stored once, after antenna B. The step is written 54 cycles after the exponent beat
of the job's last antenna, which is before the link's next job can arrive, and a lost job writes
none (see lost jobs below). Reset
sets every link's U to (16384, 0), its valid, steady and burst bits to 0 and its symbol index
to 0. A burst job's correlation is sent as zero, so its step is never valid.

Note that the step predicts the turn of the next symbol from the turn of the last one. A steady
frequency error is then followed exactly. While the step changes by more than the steady bound
from one symbol to the next the smoothing is off, and a change below the bound is still lagged.
At low SNR the noise of the step can exceed the bound, so fewer symbols are blended there.

For the interpolation the four pilots share one exponent. With M the largest bit length of v
(for v >= 0) or of -v - 1 (for v < 0) over the eight components of P, the pilot exponent is
e_P = max(0, M - 14), from 0 to 5, and each component becomes the mantissa

.. math::

   \mathit{Pm} = (v + h) \ggg e_P, \qquad h = 2^{e_P - 1} \text{ for } e_P > 0, \; h = 0 \text{ otherwise}

which lies in [-2^14, 2^14].

Interpolation
-------------

We model the channel as four taps at window delays 1 to 4 samples. The FFT window starts two
samples before the body that the hop's offset places, so these are delays -1 to +2 samples
relative to that timing. The four pilots then determine the channel exactly, and bin k of the
model is H(k) = B(k) A^-1 P with A[p][d] = exp(-j 2 pi k_p d / 32) and
B(k)[d] = exp(-j 2 pi k d / 32) for d = 1 to 4. Channels with taps outside that range are
interpolated with an error, so test channels must keep every tap at channel delays -1 to +2
samples from the hop's timing. Note that a one-sample window move shifts the taps by one sample
within the model.

scripts/gen_eq_tables.py writes the 20 x 4 coefficients C[j][p] = B(k_j) A^-1 for the data bins
as rnd(2^14 x) per component into rtl/eq/blx_eq_tables_pkg.sv. Per data bin j,

.. math::

   H = \big(\textstyle\sum_p C[j][p] \, \mathit{Pm}_p + 2^{13}(1 + j)\big) \ggg 14

per component, which fits 18 bits, and the channel in raw units is H 2^e_P.

Per-bin terms
-------------

The weight G = H / s2 is formed from H and y_n, and then both terms of the bin:

.. math::

   G = (H \, y_n + 2^{14}(1 + j)) \ggg 15, \qquad
   c_{int} = \mathrm{Re}\,G \, \mathrm{Re}\,H + \mathrm{Im}\,G \, \mathrm{Im}\,H, \qquad
   u_{int} = G^* \, m

with m the data bin's mantissa. G has the sign of H in each component, so c_int >= 0. In real
terms, \|H\|^2/s2 = c_int 2^(2 e_P + 3 - L_n) and H* Y/s2 = u_int 2^(e_P + E + 3 - L_n).

Both are brought to 12 fraction bits. With q the bit length of c_int,
a_c = 2 e_P + 15 - L_n and a_u = e_P + E + 15 - L_n, a bin whose csi would reach 2^16 is scaled
down together with its signal by 2^t, which keeps their ratio:

.. math::

   t = \max(0, q + a_c - 28), \qquad
   \mathit{csi}_a = \mathrm{rnd}(c_{int} 2^{a_c - t}), \qquad
   \mathit{sig}_a = \mathrm{sat}_{34}(\mathrm{rnd}(u_{int} 2^{a_u - t}))

per component. csi_a is unsigned Q17.12 below 2^28 + 1, sig_a is signed Q21.12, and t (0 to 25)
travels with the bin. A scale-down only happens above 48 dB, where csi saturates anyway and
the +1 of the MMSE no longer matters.

Combining
---------

In the single build the per-antenna terms go straight on. In the diversity build the combiner
holds antenna A's 20 terms until antenna B's arrive and adds each pair after bringing both to
t = max(t_A, t_B):

.. math::

   \mathit{csi} = (\mathit{csi}_A \gg (t - t_A)) + (\mathit{csi}_B \gg (t - t_B)), \qquad
   \mathit{sig} = (\mathit{sig}_A \ggg (t - t_A)) + (\mathit{sig}_B \ggg (t - t_B))

These shifts truncate. csi is then below 2^29 + 2 (30 bits) and sig fits 35 bits.

MMSE and output
---------------

The divisor is d = csi + 4096 (csi + 1 in Q.12), and its reciprocal gives y_d and L_d. The
signal is brought to the divisor's scale and multiplied:

.. math::

   n = \mathrm{sat}_{20}(\lfloor \mathit{sig} \, 2^{15 - L_d} \rfloor), \qquad
   z = \mathrm{sat}_{16}((n \, y_d + 2^{17}) \ggg 18)

per component, which is z in Q3.12. The output CSI is
csi_out = min((csi + 32) >> 6, 65535), unsigned Q10.6. For example, a QPSK symbol at 30 dB on
one antenna leaves with csi_out near 64000 and z near (+-2896, +-2896) times 1000/1001.

Interference-aware erasure
--------------------------

In the 2.4 GHz band a link meets bursts that cover its whole band for a few symbols and narrow
interferers that sit on a few bins for many symbols. The decoder downstream handles a zero LLR
as an erasure far better than a confident wrong one, so with cfg.erase_en set the equalizer marks
the bins and symbols it can see are hit, and the demapper sends every LLR of a marked bin as
zero. A marked bin leaves with mmse_demap_bin.erased set and keeps its z and csi. The settings
come with the job descriptor, so a job uses those of its own hop. With erase_en clear no bin is
marked, no job is a burst, and every output equals the release.

Two tests mark bins. The bin test compares each data bin's decision error with what noise alone
would give, and catches narrow interferers. The burst test compares a symbol's null power with
the stream's noise estimate, and marks all 20 bins of a symbol that a wideband burst hits.

Decision
~~~~~~~~

blx_eq_decision takes each data bin's combined terms (see combining; in the single build the
terms of the one antenna), c = csi (unsigned, 12 fraction bits) and n = sig (signed, 12 fraction
bits per component), in parallel with the MMSE division. Because n / c is the unbiased
zero-forcing value, the nearest constellation point X is found by comparing n with c times the
decision levels, with no division. The error e = n - c X is taken at a scale that follows the bit
length of c, so that it has about the same resolution relative to the noise at every SNR:

.. math::

   q = \mathrm{bitlen}(c), \qquad g = \max(0, (q - 3) \gg 1), \qquad
   c_s = \lfloor c \, 2^{12 - 2g} \rfloor, \qquad v = n \ggg g

per component of n. g is 0 to 13, and c_s is below 2^16 and at least 2^14 whenever c >= 8.
The four levels are the integers

========= ======= ==========================
level     value   meaning
========= ======= ==========================
K_Q       23170   rnd(2^15 / sqrt 2)
K_I       10362   rnd(2^15 / sqrt 10)
K_M       20724   rnd(2^15 2 / sqrt 10)
K_O       31086   rnd(2^15 3 / sqrt 10)
========= ======= ==========================

and each is brought to the scale of v as x_K = (c_s K) >> (27 - g), which is below 2^17. For
each component of v the decision and its error d are

================================ ========= ==================
condition                        point     d
================================ ========= ==================
QPSK, v >= 0                     +Q        v - x_Q
QPSK, v < 0                      -Q        v + x_Q
16-QAM, v >= x_M                 +O        v - x_O
16-QAM, 0 <= v < x_M             +I        v - x_I
16-QAM, -x_M <= v < 0            -I        v + x_I
16-QAM, v < -x_M                 -O        v + x_O
================================ ========= ==================

and e_s = sat_14(d) per component. The modulation is mod16 of the job. In real units e_s is
(n - c X) 2^-g, and c_s 2^(2g - 12) is c, so the factors 2^g cancel in the test below. The class
m of the point is the number of components decided as O (0, 1 or 2) in 16-QAM and 1 in QPSK,
which gives \|X\|^2 = 1/5, 1 and 9/5 for m = 0, 1, 2.

Bin test
~~~~~~~~

Under noise alone e = H^*(w - dH X) / s2 per antenna, with w the noise of the data bin and dH the
error of the interpolated channel, so \|e\|^2 / c has the mean 1 + g_j \|X\|^2. The noise gain of
the interpolation at data bin j is

.. math::

   g_j = \sum_p \big(\mathrm{Re}\,C[j][p]^2 + \mathrm{Im}\,C[j][p]^2\big) / 2^{28}

from the rounded coefficients of the interpolation above, 0.84 to 1.15. scripts/gen_eq_tables.py
writes the factor table

.. math::

   F[j][m] = \mathrm{rnd}\big(2^{12} (1 + g_j P_m)\big), \qquad P_0 = 1/5, \; P_1 = 1, \; P_2 = 9/5

as EQ_ERASE_FACTOR, unsigned 14-bit integers from 4785 to 12537. For example, data bin j = 0 has
F = 5034, 8785 and 12537. With t = cfg.erase_bin_shift, the squared error and its limit are

.. math::

   A = \mathrm{Re}\,e_s^2 + \mathrm{Im}\,e_s^2, \qquad
   \Lambda = (c_s \, F[j][m] \, 2^t) \gg 12

and the bin fails the test when A > Lambda and the test is on for the symbol. This is the test
\|e\|^2 > T c (1 + g_j \|X\|^2) with T = 2^t. Lambda stays below 2^25, and a saturated component
gives A >= 2^26, so such a bin always fails (any saturation from 14 bits up gives the same
verdict). The test is on when erase_en is set and c' >= 2, where
c' is the stream's symbol count after the noise update (in the diversity build, of both antennas'
streams). No bin is tested while the noise estimate rests on one symbol, which is always the
case on the first data symbol of a hop.

The factor assumes the pilots are not smoothed. With smoothing on, the channel error is smaller
and the test is a little stricter than T says. Above 48 dB, where the per-bin terms are scaled
down by 2^t (see the per-bin terms), \|e\|^2 / c shrinks by the same factor and the test loses
sensitivity. An interferer that moves a point close to another point leaves a small error, so
the bin is not caught. This happens in either modulation once the interferer's amplitude grows
past about half the point spacing, because it then carries many received points over a decision
boundary toward another point, and in 16-QAM it also happens whenever that amplitude is near a
multiple of the point spacing. A tone of a given power over the noise is therefore often missed
below an SNR that depends on the modulation (see the defaults below), and in a faded bin, where
it moves the unbiased point further. In the diversity build the tone's copies at the two
antennas add with the phase between their paths, and where they cancel the bin is not caught
either.

Burst test
~~~~~~~~~~

Each antenna symbol is judged at its exponent beat, against its stream's stored state before the
noise update: N, c, the burst run r, the seeded bit and the carried length q. With
b = cfg.erase_burst_shift, the symbol is over the threshold when

.. math::

   \mathrm{erase\_en} \;\wedge\; c \ne 0 \;\wedge\; (S \gg b) > R, \qquad
   R = \begin{cases} \max(N, 64, 2^q - 1) & c = 1 \\ \max(N, 64) & c \ge 2 \end{cases}

and it is a burst when it is over and r < 3. An over symbol with r = 3 is taken as a new noise
level instead: it is not a burst, and its stream restarts the estimate from it. A stream with
c = 0 has no earlier estimate (it was cleared) and has no burst. On the first data
symbol of a hop the stored N is the estimate of the stream's previous hop, so a burst that lands
on a hop's first symbol is caught and does not seed the new hop's estimate. A job is a burst
when any of its antenna symbols is. Every bin of a burst job leaves with erased set.

The carried length q (6 bits) is the bit length of the estimate that the stream's last restart
replaced. A restart that is not a burst stores q' = bitlen(N) of the N it read, and every other
symbol stores q unchanged. The second symbol of a hop, whose N is the first symbol's own null
power, must therefore also pass the estimate carried from the previous hop, taken as all ones of
its bit length, which is 1 to 2 times that estimate. For example, a carried N of 21,611 has
q = 15 and gives R = 32,767 unless the first symbol's N is larger. After a new level the carried
estimate is the older, lower one and changes nothing, and a cleared stream has q = 0. The first
symbols of a hop are not judged on noise alone, because the CFO that the search leaves puts data
power into the null bins until tracking has removed it (see the defaults below), and the carried
estimate rests on up to 15 symbols of the earlier hop, where that leakage has died out.

A burst symbol is equalized like any other symbol, with N_f from the noise update and its own
pilots, but leaves nothing behind that later symbols use:

- its stream stores N, c and R_p unchanged, and L'_p as its L_p (see the pilots above),
- the link's step store marks the job a burst, so the next job does not follow it, and smoothing
  starts again three jobs later, as after a dropped symbol,
- its CPE is sent as zero with burst set, so tracking moves neither its phase loop nor its timing.

The per-stream erasure state is updated with the rest of the state:

=========== ==================================== ==========================================
field       burst symbol                         any other symbol
=========== ==================================== ==========================================
r           r + 1                                0
seeded      seeded and not first_of_hop          1
q           q                                    bitlen(N) on a restart, q otherwise
=========== ==================================== ==========================================

A burst on a hop's first symbol stores the estimate carried over from the previous hop
unchanged, so the next clean symbol updates that estimate (c' = min(c + 1, 15)) instead of
restarting from its own 8 null bins, and its CSI is as steady as that of the hop without the
burst. Its job is blind (see the common phase below), so tracking skips its CPE as it skips a
burst's. A zero CPE alone would not do, because tracking takes an angle from it. A clean symbol
after a run of three bursts is judged as usual and updates the stored estimate. A fourth symbol
over the threshold is taken as a new noise level, so a lasting rise of the noise floor is
followed after three erased symbols instead of being erased for the rest of the hop. That symbol
has no bin test, since its estimate rests on one symbol.

In the diversity build each stream is judged and updated on its own, and the job's verdict is
the OR of the two. When only one antenna's symbol is a burst, the other stream stores its new
state as usual, so the next job's correlation adds a one-symbol step of one antenna to a
two-symbol step of the other. A wideband burst reaches both antennas, so we accept this.

Note that the carried estimate also follows the stream's digital gain. A gain raised by 2^b or
more at a hop boundary makes the hop's first symbols bursts, and the fourth of them is taken as
a new level.

Statistics and defaults
~~~~~~~~~~~~~~~~~~~~~~~

One cycle after a job's last equalized bin, eq_stats_erase_valid reports its link, the number of
its bins that failed the bin test (0 to 20) in eq_stats_erase_bins and its verdict in
eq_stats_erase_burst. A burst job reports zero bins. Every job reports, with erasure off too,
except a lost job.

The defaults are t = 4 (T = 16) and b = 3 (a burst needs 8 times the estimate). We chose them
from the statistics of the estimates, in a short calculation that draws the noise estimate,
the decision error and the null power from their distributions (not a simulation of the RTL).
The estimate of a hop's second symbol rests on 16 null bins, so the true noise is often above it:

- With T = 8, about 0.07% of clean bins would fail averaged over a hop and 0.15% on a hop's
  second symbol. With T = 16 the rate is near 10^-6.
- In a bin at the mean channel gain, a tone 20 dB over the noise fails the test with T = 16 on
  99.6% of symbols for the points with two outer components (F from 10295 to 12537), the hardest
  class, and on 99.2% on the hop's second symbol. QPSK and the other classes fail on practically
  every symbol. The tone figures come from ``make float-erase``, which draws the tone's phase on
  every symbol, for one antenna with the pilots unsmoothed. They hold while the tone leaves the
  decision on the sent point, from about 21 dB of SNR in QPSK and 28.5 dB in 16-QAM, with the SNR
  taken over the noise of the whole sample stream as in the testbench (the SNR of a used bin is
  1.25 dB higher). Below that the tone carries many received points over a decision boundary,
  where the error to the point decided is small, so the bin is often not caught. Counted over
  every data bin and every point, the tone's bin still fails on at least 99% of the symbols after
  a hop's first from 20.5 dB in QPSK and from 28 dB in 16-QAM, but on 97% at 20 dB and 57% at 15
  dB in QPSK, and on 95% at 27 dB and about 30 to 35% from 15 to 22 dB in 16-QAM.
- With b = 2, a clean second symbol (S and N each on 8 null bins) would be a burst 0.42% of the
  time. With b = 3 it is 0.007%, and later symbols are far lower. A burst 20 dB over the noise
  gives S / N near 100, well above 8.

The top-level clean-link test at 30 dB (top_erase_clean_30db), run once by hand with
``+ERASE_BIN_SHIFT=3 +ERASE_BURST_SHIFT=2`` added, erased 0.37% of clean QPSK bins and 0.46% of
clean 16-QAM bins and judged 0.28% of clean symbols bursts, so the real impairments at high SNR
add to the noise more than the calculation assumes. At the reset values t = 4 and b = 3 the same
lines in ``make test`` erase no clean bin in the single build and judge no burst, at 30 dB and at
8 dB.

The calculation takes the null power as noise alone, which it is not on the first symbols of a hop.
The search leaves a CFO that tracking removes over about five symbols, and the data bins leak into
the nulls until then, mostly into DC (34 % of the leakage) and bins -13 and 13 (17 % and 19 %). We
measured this on the line top_erase_clean_30db (``make test``, seed 82) and on the same line run by
hand with seeds 101 to 107, with a diagnostic (not kept in the tree) that passed the signal and the
noise of each window through the receiver's FFT separately. Over those 640 hops the search left 539
Hz rms (2.4 kHz at most), and the leakage averaged 25, 23, 17 and 9 % of the thermal null power on
symbols 0 to 3 and under 1 % from symbol 5 on, with single symbols at several times the thermal
power. Before the carried estimate was added, one clean second symbol of top_erase_clean_30db (seed
82) was a burst. Its first symbol's null power was 0.18 of the thermal mean, and its own was 8.67
times that where the noise alone gave 5.65. Drawing noise around the leakage of the 640 hops put a
clean second symbol over b = 3 with a probability of 1.5e-4, against 7.7e-5 for noise alone. With
the carried estimate none of 11.5 million draws passed, except on a link's first hop, which has no
carried estimate and stays at 7e-4 because a cold search leaves more CFO.

The leakage follows the signal, so it grows by 10 dB for every 10 dB of SNR while the noise does
not. The same line, run by hand with ``+SNR_DB=40`` on seeds 82 and 101, judged 14 and 16 of
1,064 clean symbols bursts, and with ``+SNR_DB=35`` on seed 101 it judged 2. Every one of
them was judged against the carried estimate, most on a hop's first symbol, where the carried
estimate is the only one. Above about 30 dB the burst test therefore needs a search that leaves
less CFO.

A run limit of three lets a three-symbol burst be erased whole. With a limit of two the third
symbol of such a burst would restart the estimate at the burst's level and leave the clean
symbols after it with a noise estimate many times too high. A clean symbol after the run keeps
the estimate from before the burst, where a restart on it would rest its CSI on 8 null bins, which
moves it by about 1.3 dB (one standard deviation) against the run without the burst.

The reciprocal
--------------

blx_nr_recip serves both the noise and the divisor. For an input x >= 1 of W bits (W >= 16),
with L the position of its leading one:

1. the mantissa is x_m = floor(x 2^(15 - L)), so 2^15 <= x_m < 2^16,
2. the seed is y_0 = rnd(2^23 / (257 + 2i)), i = bits 14 to 8 of x_m, from a 128-entry table,
3. t = x_m y_0, and e = 2^31 - 1 - t, which is the one's complement of t's low 31 bits,
4. the result is y = (y_0 (e >> 14)) >> 16.

Then 1/x is about y 2^-(15 + L), within a relative error of 2^-13, and y <= 2^15 - 1. The
latency is 5 cycles. The error term is one LSB short of 2 - x y_0, which saves an adder. The
caller gives the number of leading zeros of x as a 64-bit word (63 - L) beside x, so the noise
estimate can count them in the cycle that applies the noise floor.

Common phase and pilot SNR
--------------------------

Per antenna symbol, with L' the turned LS values of the previous symbol from above,

.. math::

   \rho = \sum_p LS_p \, L'^*_p, \qquad P = \sum_p |LS_p|^2

and in the diversity build the two antennas' rho are added. The CPE output is rho >>> s per
component, where s = max(0, M - 15) and M is the largest bit length of v or -v - 1 over the two
components, so both fit 16 bits. On a job with first_of_hop set the correlation is sent as zero
with first_of_hop set, and tracking makes no loop update. On a burst job, and on a blind job, the
correlation is sent as zero with burst set, and tracking makes no loop update and drops the job's
timing vote. A job is blind when erase_en is set, first_of_hop is clear and the seeded bit of its
stream is clear, so it has no clean symbol of the hop to measure its phase against (this is the job
after a burst on a hop's first symbol). Apart from its CPE a blind job is an ordinary job: its bins
are judged as usual, it is not counted as a burst, and the step store does not mark it. The burst
bit is clear on every other job, and in the diversity build it is set when either antenna's symbol
is a burst or either stream is blind. The pilot SNR of these jobs is sent as computed.

Tracking adds up these angles as the phase steps from one symbol to the next, so rho must not
use the smoothed reference. Against R' a phase offset that the smoothing has not yet followed
would be counted again on every symbol, and the loop oscillates from smooth_shift 4 on.

The pilot SNR of an antenna symbol is 2 P / N_f (mean pilot power over s2, so it includes the
pilots' own noise). With b = max(0, bitlen(P) - 16),

.. math::

   \mathit{snr}_a = \min\big(65535, \lfloor (P \gg b) \, y_n \, 2^{b - L_n - 8} \rfloor\big)

in Q10.6. The diversity build reports min(65535, snr_A + snr_B), the SNR after maximal-ratio
combining.

State and reset
---------------

Each of the 32 streams keeps N, c, the four references, the four previous LS values, the burst run
r (2 bits), the seeded bit and the carried length q (6 bits), 364 bits in all, in one word of a
32-entry RAM behind the RAM wrapper (blx_ram_1r1w), which builds it from eight 32 x 46 macros. The
state is read when a symbol's exponent beat arrives and written back once the symbol's pilots are
known. A job with first_of_hop set ignores the references and reads only N, c, r, q and the seeded
bit, for its burst judgement. The common phase step of each link is kept in flops beside the RAM
(see the step above). After reset, the context clear writes zeros to stream init_clear_index in
each of its 32 cycles. Control flops and the valid pipeline are reset, so a reset in mid-symbol
loses the symbols in flight and nothing else.

Lost jobs
---------

A job is lost when the FFT feed could not read its window intact, which only happens above the
input limits (FFT section). The flag comes on the exponent beat of the job's final pass, and the
equalizer copies it into the header of the job's bins (mmse_demap_hdr.lost), from which the
demapper writes the job as a dropped symbol. A dropped symbol never reaches the equalizer, and a
lost one must leave the link in the same state. So the equalizer still equalizes a lost job's bins
and sends its CPE, but it stores nothing of the job and reports neither its pilot SNR nor its
erasure. Its symbol index is not stored either, so the link's next job does not follow its
predecessor, and the smoothing and the tracked channel start again as after a dropped symbol. The
link's next jobs are then equalized bit for bit as if the lost job had never been admitted.

We hold every write back until the lost bit is known, rather than undo it afterwards, because none
of the state is needed earlier. Counted from the exponent beat of the job's final pass, the state
and the outputs of a job are

=================================== ============================== =============================
state or output                     written or sent                for a lost job
=================================== ============================== =============================
stream state (RAM), single build    +8                             not written
stream state of antenna A           +1                             not written
stream state of antenna B           +8                             not written
turn registers of the link          +3                             not written
CPE (est_trk_cpe)                   +24                            sent, tracking leaves it out
pilot SNR (est_stats)               +26                            not sent
common phase step of the link       +54                            not written
erasure report (eq_stats_erase)     one cycle after the last bin   not sent
tracked channel, exponent, seeded   after the job's decisions      not written
=================================== ============================== =============================

In the diversity build the lost bit comes with antenna B's exponent beat, at least 32 cycles after
antenna A's, while antenna A's stream state is ready 8 cycles after its own. Its write therefore
waits until the cycle after antenna B's exponent beat. The registers that hold antenna A's new state
keep it until then, because antenna B's symbol starts to load them only at the end of that cycle, so
the wait costs one flop, and only one write can wait at a time. The turn registers are written from
antenna B's pass. Antenna B reads them as antenna A found them and forms the same values, so
nothing is held there. The tracked channel of both antennas is written after the
combined decisions, when the lost bit is known anyway. No output moves, so the output timing above
and the lone-link latency are those of a job that is not lost.

Note that the lost job's own window move is not stored either. The next job's shift_step must
therefore count from the window of the link's last job that was not lost, as it does after a
dropped symbol, or the next job's CPE is measured against LS values turned by one move too few.

Verification
------------

The unit testbench runs both builds side by side against a transaction-level model of this
section, bit for bit on every equalized bin, CPE and SNR. The model computes the interpolation
matrix, the turn constants and the seeds itself instead of reading the generated table. A float
model of the same algorithms bounds the fixed-point error, and the output timing above is
checked on every job. It covers a single path, two paths at delays 0 and 2, a pilot in an exact
channel null, no noise, full-scale signal and noise, the smallest inputs, all-zero bins,
smoothing with every shift from 0 to 7, a channel that turns 0.2 rad per symbol with window
moves and every shift (where the CPE angle must match the turn within 0.1 rad), a channel that
turns 0.34 rad per symbol under smooth_shift 4, and the same with window moves, skipped symbols
and random shifts (where the EVM against the sent symbols from the third symbol of each hop must
stay below -20 dB, which a lag of 0.1 rad alone would reach), window moves with smoothing on,
short hops, back-to-back jobs of 16 links, random settings with idle gaps and larger exponents,
and a reset in mid-traffic. With channel tracking on it covers a two-path channel, short hops,
a turning channel with window moves and with dropped symbols (EVM from the third symbol of each
hop below -20 dB), bursts with smoothing, kicks of the phase loop in the NCO fields, inputs too
small for a valid step, an erased tone, 16 links and random settings with tracking switched per
hop, every equalized bin against the bench's model and the share of blended jobs printed. The
float model has no tracking, so hops with tracking on are left out of its comparison. Lost jobs are
fed in two cases: with smoothing, erasure and tracking on, the first job of every second hop and a
later job right after a burst, and with random settings over two paths, the first and the eighth
job of every hop. The same jobs then run again from cleared streams without the lost ones, and
every other job's bins, CPE, pilot SNR and erasure report must be the same in both runs. The
checker asserts that no state of a lost job is written and that it reports no pilot SNR. In the
cases with an EVM check both antennas send the same symbols. The float deviation stays below -40 dB in all but
the smallest inputs, where the integer pilots limit it. blx_nr_recip has its own test over every
mantissa, all powers of two and random inputs of both widths used.
