Decision-directed channel tracking
==================================

The four pilots give the equalizer a four-tap channel model, so its estimate carries the noise of
four observations and the model error of any longer channel. The twenty data bins give twenty
more observations per symbol once they are decided. With tracking on, each stream keeps a
channel estimate G[j] for each of its 20 data bins, made from the decisions of the earlier
symbols of the hop. The next symbol equalizes with a blend of its own pilot interpolation and G,
turned to that symbol before its first data bin, and its decisions then update G.

A symbol's weights come from its own pilots and from the decisions of earlier symbols, never from
its own. The feature is off after reset, and with it off every LLR, equalized bin, CPE and
register reads as in the release. The equalizer builds it in blx_eq_track (hardware placement
below), and the section comes with a float model and a bit-exact reference model.

Operation
---------

Take a hop in 16-QAM at 15 dB on one antenna. Data symbol 0 equalizes with its pilots, as in the
release. Its decisions and its own pilot interpolation then start G (the state is seeded).
Symbol 1 cannot blend yet, because the turn that brings G to symbol 1 needs a measured common
phase step, and symbol 0, being the first of its hop, has none. Symbol 1 only updates G, after
turning it to its own phase from its decisions. From symbol 2 on, every symbol blends:

.. math::

   H_b[j] = G_t[j] + (H[j] - G_t[j]) / 2

where H[j] is the symbol's pilot interpolation and G_t[j] is G turned by the predicted turn and
any window move. After the symbol's decisions, G is turned once more by the angle that its
decisions show against G_t, and every bin whose decision is not erased moves a part 2^-s of the
way to D[j] = Y[j] / X[j], the channel that the decision implies. With the default s = 3 the state
averages about eight symbols. On the two-path channel of the testbench this gives 1.2 dB of EVM
over the whole hop, and 1.47 dB on symbols 2 to 13, which are the ones that blend (see the
results).

The state is cleared at the start of every hop, and when the chain of a link's symbols breaks
(a dropped or burst symbol). A clear costs no RAM write, because a cleared state is only marked
as not seeded and the next update starts it again from that symbol's pilot interpolation.

Settings
--------

Two per-link settings are applied at the hop boundary like every other shadow setting and carried
with the job. They take byte 3 of CFG and CFG_ACTIVE (interface specification, "Control and
interrupt", link page), laid out as byte 0 of ERASE_CFG, because a field of CFG starts on a
nibble and the free bits 15:12 cannot hold a one-bit enable and a three-bit shift that way.

====== =============== ======= ============================================================
bits   field           reset   meaning
====== =============== ======= ============================================================
24     track_en        0       decision-directed channel tracking on
30:28  track_shift     0       s, the averaging shift of the state, 1 to 7
====== =============== ======= ============================================================

The shift resets to 0, so that CFG reads after reset as it did before the feature, and software
writes it together with track_en. We use s = 3, the value of every figure in this section. A
shift of 0 would replace the state by the last symbol's decisions and is not allowed while
track_en is set. The
pilots' weight in the blend is fixed at 1/2. Over three links of 12 hops at 15 dB in 16-QAM with
s = 3 (``make float-ddt FLOAT_ARGS=--sweep``), the weights 1/2, 1/4 and 1/8 gave an EVM of
-13.77, -13.74 and -13.51 dB, against -12.58 dB with tracking off.

State and formats
-----------------

Each stream keeps, for data bin j = 0 to 19, G[j] with 18-bit signed components in units of
2^e_G of the raw FFT units, the units of the pilot estimates. e_G (3 bits) is the pilot exponent
e_P of the symbol that wrote the state, so G is in the format of the interpolated H of that
symbol. Each stream also keeps its seeded bit. Each link keeps the turn registers of its last
job that was not lost: its NCO phase phi and increment inc (24 bits each, as the job descriptor
carries them), its corrected advance A (24 bits), and the angle a (16 bits, 2 pi / 2^16) of its
common phase step.
The step's valid bit is the one the equalizer already stores for smoothing.

The state is valid for a job when tracking is on, the stream is seeded, and the job follows its
predecessor in the sense of the equalizer section (first_of_hop clear, the next symbol index, the
last job not a burst). A dropped symbol therefore leaves the next job with no valid state, as
does a burst, and every first job of a hop.

We round half up, and >>> is an arithmetic shift, as in the equalizer section.

Realignment
~~~~~~~~~~~

Before use the state is brought to the current antenna symbol's pilot exponent. With d = e_G -
e_P, each component becomes sat_18(G 2^d) for d >= 0 and (G + 2^(-d-1)) >>> -d for d < 0.

Predicted turn
~~~~~~~~~~~~~~

The turn that brings G from symbol n to symbol n + 1 must be known before the first data bin of
n + 1, so it cannot use that symbol's own pilots. We predict it from the last measured step and
from what tracking's phase loop changed in the NCO since. The loop moves the NCO's phase advance
between symbols by its kick and by its change of increment, and the step of the next symbol
falls by exactly that much. Let L = 40 + shift_step be the distance in samples from job n's
window to job n + 1's, and phi and inc the NCO fields of job n + 1. Then

.. math::

   \mathit{adv} = (\phi - \phi_n) \bmod 2^{24}, \qquad
   B = (\mathit{adv} - L \, \mathit{inc}_n) \bmod 2^{24}, \qquad
   c = \mathrm{wrap}_{24}(A_n - B)

.. math::

   \theta = (a_n + ((c + 2^7) \ggg 8)) \bmod 2^{16}

and the link stores A = (adv - L inc) mod 2^24, phi and inc for the next job. In tracking's own
terms A_n - B is the kick of job n - 1 less the kick of job n, less job n's distance times the
change of increment that took effect at job n. The turn T is read from a constant table of 1024
entries, T = (rnd(2^14 cos(2 pi i / 1024)), rnd(2^14 sin(2 pi i / 1024))) with i = ((theta + 32) >>
6) mod 1024, whose angle is within 0.18 degrees of theta. The turn is usable when the job follows
its predecessor and the stored step is valid. Otherwise T = (16384, 0).

For a window move the turn of data bin k is formed as the pilots' is, from a constant table of the
20 data bins with C_j = rnd(2^14 cos(2 pi k_j / 32)) and S_j = rnd(2^14 sin(2 pi k_j / 32)):

.. math::

   V_j = (T (C_j \pm j S_j) + 2^{13}(1 + j)) \ggg 14

per component, with the sign of shift_step, and V_j = T without a move. The turned state is
G_t[j] = sat_18((G_a[j] V_j + 2^13 (1 + j)) >>> 14) per component, with G_a the realigned state.

Blend
~~~~~

When the state is valid and the turn usable, bin j equalizes with

.. math::

   H_b = \mathrm{sat}_{18}(G_t + ((H - G_t) \ggg 1))

per component in place of H, in the per-bin terms of the equalizer section. Everything after,
combining, the MMSE division, the decision and the erasure tests, is unchanged. The erasure's
factor F assumes the unsmoothed pilot channel, so with the blend, as with smoothing, the bin test
is a little stricter than T says.

Update
~~~~~~

The decision unit's point X on each combined bin gives 1/X from a constant table. Its components,
in 14 fraction bits, are

================================ ================= ======================================
decision                         value             component of 1/X
================================ ================= ======================================
QPSK                             11585             rnd(2^14 / sqrt 2)
16-QAM, both components inner    25905             rnd(2^14 sqrt 10 / 2)
16-QAM, one outer, inner part    5181              rnd(2^14 sqrt 10 / 10)
16-QAM, one outer, outer part    15543             rnd(2^14 3 sqrt 10 / 10)
16-QAM, both components outer    8635              rnd(2^14 3 sqrt 10 / 18)
================================ ================= ======================================

with the sign of the decided component for the real part and the opposite sign for the
imaginary part, since 1/X = conj(X) / ``|X|^2``. The squared magnitude takes only three values,
so no divide is needed. With m_j the data bin's mantissa and E its block exponent, the channel
that the decision implies is

.. math::

   D_j = \mathrm{sat}_{18}\big(\mathrm{rnd}((m_j \cdot 1/X_j) \, 2^{E - e_P - 14})\big)

per component, in the units of G_t. In the diversity build each antenna forms its own D from its
own mantissas and the combined decision.

The state is then turned to the symbol's own phase by what its decisions show. Over every
antenna and every bin that is not erased, rho_d = sum D_j conj(G_t[j]) is formed exactly, brought
to 16 bits as the CPE is (equalizer section, common phase), and made a unit phasor R as the
common phase step is (the shared CORDIC magnitude, the reciprocal, and R = (16384, 0) when the
magnitude is below 4096). Each bin then stores

.. math::

   B_j = \mathrm{sat}_{18}((G_t[j] \, R + 2^{13}(1 + j)) \ggg 14), \qquad
   G'[j] = B_j + ((D_j - B_j) \ggg s)

per component, or G'[j] = B_j when bin j is erased. When the state was not valid for the job,
B_j is the job's own pilot interpolation H[j] and no rho_d is needed. The stream stores e_G =
e_P, and its seeded bit is set unless the job was a burst. With tracking off for the hop nothing
is stored except the link's turn registers, and a lost job stores nothing at all (equalizer
section, lost jobs).

Why the turn is predicted this way
----------------------------------

The release's smoothing turns the stored pilots by the last step alone, and only once that step
agrees with the one before it within 3 degrees. At 15 dB that test fails on most symbols (in QPSK
the release blends 14.0% of symbols where 79% could blend, line top_blend), so a state that needed
it, or that was cleared whenever it failed, would seldom be used. The turn above is used on every
symbol that follows its predecessor, and its error at 15 dB in 16-QAM over the testbench's channel
is

============================================ =========== ============== ================
turn                                         build       rms            99th percentile
============================================ =========== ============== ================
last step and the loop's correction (chosen) single      4.24 degrees   10.70 degrees
last step alone                              single      6.60 degrees   16.90 degrees
last step and the loop's correction (chosen) diversity   2.85 degrees   7.59 degrees
last step alone                              diversity   4.42 degrees   11.53 degrees
============================================ =========== ============== ================

from ``make float-ddt``, over 1,152 turned symbols per build against the true phase change of the
channel. The loop's correction removes the part of the step that tracking itself caused. What is
left is mostly the pilot noise of the last step. A turn error
e costs the blended channel an error of about (e/2)^2 of its power, which at 4.24 degrees is
-28.6 dB and well under the noise at 15 dB.

The state is then brought to the symbol's own phase by its decisions rather than by the symbol's
pilot step. The pilot step rests on four pilots against four and is about as noisy as the
prediction, and each symbol's turn error would stay in the state for about 2^s symbols. The
decisions measure the same angle over 20 bins per antenna. In the same sweep the pilot step in
their place gave -13.63, -13.43 and -13.12 dB for the three weights, and the angle from the
decisions is ready with the decisions, where the pilot step is not.

Chain breaks
------------

============================ ================================================================
event                        what the state does next
============================ ================================================================
hop start                    Not valid for the hop's first job, which starts it from its own
                             pilot interpolation and decisions. The second job updates it
                             without blending, because the first job's step is never valid.
                             The third blends.
dropped symbol               The next job does not follow its predecessor, so it starts the
                             state again like a hop's first job, and the job after it updates
                             without blending, since the restarted job's step is not valid.
burst symbol                 Its bins are erased, and it leaves the stream not seeded, so the
                             next job starts the state again, as after a drop.
lost symbol                  Nothing of it is stored, so the next job finds the state as a
                             dropped symbol leaves it.
window move                  The state is kept. Both turns carry the move, bin by bin.
step not valid               The job does not blend, and still updates the state, turned by
                             its decisions. A job that follows its predecessor keeps the state.
step not steady              Nothing changes. The steady test is smoothing's and does not
                             gate tracking.
============================ ================================================================

The float model shows each break on 8 links of 12 hops at 15 dB in 16-QAM, single build
(``make float-ddt``). Each event is placed at data symbol 6 of every hop, except the hop start,
and the burst, which hop 0 does not carry. The table gives the EVM of three symbols with tracking
off and on, and how many of the 96 hops blended on each of them.

============================== ========== ========== ========== ===========================
event                          symbols    off (dB)   on (dB)    blended
============================== ========== ========== ========== ===========================
hop start                      0, 1, 2    -12.06     -12.46     0, 0 and 96 of 96
dropped symbol 6               7, 8, 9    -12.40     -12.78     0, 0 and 96 of 96
burst on symbol 6, erasure on  7, 8, 9    -12.34     -12.75     8, 8 and 94 of 96
window move of -1 at symbol 6  6, 7, 8    -11.26     -13.49     96, 96 and 96 of 96
CFO step of 1.5 kHz at 6       6, 7, 8    -12.03     -13.29     96, 96 and 96 of 96
no event                       7, 8, 9    -12.40     -13.86     96, 96 and 96 of 96
============================== ========== ========== ========== ===========================

The CFO step stands for a run of steps that are not steady. Tracking's loop pulls in over the
following symbols, the release's steady test fails meanwhile, and tracking keeps blending with a
turn that follows the loop.

Diversity build
---------------

Each antenna has its own state, its own D and its own realignment, since the two channels and
their exponents differ. Both use the link's one predicted turn and the one turn R from the
decisions, whose rho_d adds both antennas. In the equalizer antenna A's data bins are equalized
before antenna B's arrive, so A's turned state and mantissas must be held until the combined
decisions come, beside the terms the combiner already holds.

Hardware placement and latency
------------------------------

The state is 32 streams of 20 bins of 36 bits (23,040 bits), a one-read one-write RAM of 640
words behind the RAM wrapper, which builds it from five 128 x 64 register-file macros. Word
20 s + j holds bin j of stream s. Each antenna symbol whose state is valid reads its stream's 20
words while its data bins stream in, and a job with tracking on writes them once after its
decisions, so each port is busy at most 20 of every 32 cycles and no arbitration is needed. The
per-stream exponent and seeded bit (128 bits) and the link's NCO fields and corrected advance
(72 bits per link) are flops, and the step's angle (16 bits) is stored with the common phase step
of the equalizer section.

blx_eq_track_read predicts the turn at the exponent beat, in six stages (the link's registers and
step, the advance and 40 inc, the distance, B and the new A, c, the table index, the table). The
table holds the cosine alone. The rounded sine of entry i equals the rounded cosine of entry
(i - 256) mod 1024 for every i, which the table's generator checks, so the sine is read there. The
turn is held from cycle 7 after the exponent beat until the symbol's last bin has used it, and in
the diversity build antenna B reuses antenna A's. The new A, phi and inc go into the link's registers
in cycle 3 of the job's final pass, antenna B's in the diversity build, when the lost bit is known.
Counted from a bin's data beat, the bin then takes

=========== ==========================================================================
cycles      step
=========== ==========================================================================
+5          the window-move constants of the bin, and the RAM read address
+6, +7      V_j, the products and the rounded sum, and the RAM read with its data
            registered
+8          realignment to the symbol's pilot exponent, which is known from cycle 9
+9 to +12   G_t, six partial products each, their join, the rounded sums and the
            saturation
+13, +14    the blend in the bin path, between interpolation 4 and weight 1
=========== ==========================================================================

so the turned state meets the bin's pilot interpolation with no wait, and the bin path is two
cycles longer. The bin's context and reciprocal are taken two cycles later than in the release
to match.

blx_eq_track_update takes each combined decision beside the MMSE division. Counted from the
decision of a bin, 1/X is selected (+1), the products with the mantissas are formed in pieces (+2),
the complex sums of the pieces with the rounding half are taken in a low and a high part (+3) and
joined (+4), and D follows (+5). The products with the conjugate turned state are formed in four
pieces (+6) and joined (+7), each antenna's term (+8) and the sum over the antennas (+9) follow,
both kept in two halves, and the sum over the job's bins is accumulated in the same halves with the
low half's carries registered, so rho_d is complete 11 cycles after the job's last decision. Its
normalization takes 2 cycles, the CORDIC 17, the reciprocal 5 and the scaling 4, so R is known 39
cycles after the last decision. Each bin's D, base and erased bit wait 53 cycles for it (73 for
antenna B's), and the write pass then takes each bin through the copies of its operands, the six
pieces of the product with R, their join, the rounded sums, the saturation, the difference to D and
the update, and writes it 6 cycles after it entered the pass. The stream's exponent and seeded bit
are written as its first bin enters the pass.
Antenna A's 20 bins pass first, then antenna B's. Antenna A's mantissas and bases are held in a
20-entry buffer until antenna B's bins arrive, beside the combiner's terms, and every bin's record
waits in a fixed delay for its decision (17 cycles after its hand-over in the single build, 20
after antenna B's in the diversity build).

The update is built from three modules along these steps: blx_eq_track_implied forms D,
blx_eq_track_angle forms rho_d and R, and blx_eq_track_write holds the bins and runs the write
pass. blx_eq_track_update only connects them. The CORDIC, reciprocal and scaling that make rho_d
a unit phasor are the module blx_eq_phasor, which the common phase step uses as well.

At the top level (first data beat 2 cycles after the exponent beat) the last word of a job is
written 115 cycles after the exponent beat in the single build, and 138 cycles after antenna B's
in the diversity build (118 for antenna A's stream). The next symbol of a stream reads its
exponent and seeded bit at its exponent beat and its first word 6 cycles after its first data
beat. The equalizer's input rule on a link's jobs therefore rises from 60 to 128 cycles between
their exponent beats, which leaves room for first data beats up to 13 cycles after the exponent
beat, and the equalizer checker asserts both orders: every stream's exponent and seeded bit are
written before its next exponent beat, and its last word before its next read. At the top level a link's next job
enters the FFT only after its previous job has left the demapper, so its exponent beat comes
about 145 cycles or more after the previous one, and the rule holds.

The output timing of the equalizer section grows by the two cycles of the blend in both builds,
with tracking on or off, and the lone-link latency with it (results below).

Results
-------

EVM of the equalized data bins against the sent points, every data symbol of every acquired hop,
over the two-path channel of the testbench (second path at 1 or 2 samples, gain 0.5, random
phase, CFO up to 20 kHz, offsets up to 8 samples). Each line is 8 links of 12 hops with the same
draws for tracking off and on, so each figure rests on 26,880 bins. The targets are the
architecture's.

All lines come from ``make float-ddt``, which fails when a target is missed.

=============================================== ========= ========= ========= ==========================
case                                            build     off (dB)  on (dB)   target
=============================================== ========= ========= ========= ==========================
15 dB, 16-QAM, smoothing off                    single    -12.29    -13.50    1 dB better, met (1.21)
15 dB, 16-QAM, smoothing off                    diversity -16.44    -17.67    1 dB better, met (1.23)
same, symbols 2 to 13 only                      single    -12.34    -13.81
same, symbols 2 to 13 only                      diversity -16.44    -17.91
15 dB, 16-QAM, smoothing on (shift 2)           single    -12.38    -13.48    1 dB better, met (1.10)
15 dB, 16-QAM, smoothing on (shift 2)           diversity -16.63    -17.66    1 dB better, met (1.03)
30 dB, 16-QAM, smoothing off                    single    -26.98    -28.26    stated, the RTL within 0.5
30 dB, 16-QAM, smoothing off                    diversity -31.32    -32.59    stated, the RTL within 0.5
30 dB, QPSK, smoothing off                      single    -26.98    -28.31    stated
30 dB, QPSK, smoothing off                      diversity -31.32    -32.62    stated
8 dB, QPSK, smoothing off                       single    -6.48     -7.52     at most 0.2 dB worse, met
8 dB, QPSK, smoothing off                       diversity -9.80     -11.03    at most 0.2 dB worse, met
8 dB, 16-QAM, smoothing off                     single    -6.43     -7.42     stated
8 dB, 16-QAM, smoothing off                     diversity -9.82     -10.93    stated
15 dB, QPSK, second path 0.25 at 4 samples      single    -8.42     -10.87    stated
15 dB, QPSK, second path 0.25 at 4 samples      diversity -11.58    -13.86    stated
15 dB, 16-QAM, second path 0.25 at 4 samples    single    -8.37     -10.00    stated
15 dB, 16-QAM, second path 0.25 at 4 samples    diversity -11.55    -13.35    stated
30 dB, 16-QAM, second path 0.25 at 4 samples    single    -9.87     -12.09    stated
30 dB, 16-QAM, second path 0.25 at 4 samples    diversity -13.18    -15.61    stated
30 dB, 16-QAM, second path 0.5 at 4 samples     single    -3.50     -4.89     stated
30 dB, 16-QAM, second path 0.5 at 4 samples     diversity -7.32     -8.65     stated
=============================================== ========= ========= ========= ==========================

At 8 dB the decisions are wrong more often, but the update still gains, so no error propagation
shows at that SNR. The second path at 4 samples puts a tap at +3 from the timing, outside the
interpolation model. The 30 dB figures with tracking off are close to those of the testbench's own float
model with the equal-halves sync body (-26.95 and -31.39 dB on top_evm and top_evm_div, verification
plan, "Other lines on the equal-halves RTL"), since the transmitter here draws its channel and
sync symbol as the testbench does.

The fixed-point reference model follows this section. Its self-test (``make test TEST=ref_model``)
runs the release's four self-test links twice, with the tracking hooks present and tracking off,
and with the hooks skipped, which is the release's code path, and every packet agrees field by
field. It then runs one link of 14 hops of 16-QAM at 15 dB over the two-path channel in each
build with tracking off and on, and runs the float model on the same samples:

================== ============= ============ ============ =========== ============= ============
build              seed          off (dB)     on (dB)      gain (dB)   float gain    packets equal
                                                                       (dB)          with off
================== ============= ============ ============ =========== ============= ============
single             1             -12.69       -13.91       1.22        1.22          784 of 784
diversity          1             -15.93       -17.13       1.19        1.19
single             2             -12.37       -13.51       1.14        1.14          784 of 784
diversity          2             -15.99       -17.30       1.31        1.31
single             3             -12.42       -13.62       1.20        1.22          784 of 784
diversity          3             -16.28       -17.51       1.23        1.23
================== ============= ============ ============ =========== ============= ============

The packets column counts the four release links of each seed together (196 packets each). The
fixed-point EVM with tracking on is within 0.01 dB of the float model's in every run.

The self-test requires the fixed-point EVM with tracking within 0.5 dB of the float model's and
the two gains within 0.3 dB of each other. It requires only 0.5 dB of gain, because one link of
14 hops is too few for the 1 dB target, which the float model's lines above show.

Limits and open points
----------------------

- The blend adds two cycles to every symbol's path, also with tracking off, because the bin path
  has one timing for both.
- The second symbol of every hop and of every restarted chain never blends. About a seventh of
  the symbols of a hop are therefore equalized as in the release.
- A path outside the interpolation model's delay range biases H. Tracking halves that bias on
  the blended symbols, since the pilots keep half the weight, and wrong decisions limit it further
  where the bias is large.
- The state's components saturate at 18 bits. The one-pole update truncates, so the state can
  stay up to 2^s LSB from the mean of D, which matters only for inputs so small that H has few
  significant bits.
- The reference model takes the settings from its own per-stream copy at a link's first job of a
  hop, while the hardware carries them with the job from CFG. The top-level testbench gives the
  model the settings with each register write, and its tests switch tracking only before a
  link's start, where both agree from the first hop.
