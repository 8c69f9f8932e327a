Shared FFT
==========

Every data symbol of every link goes through one FFT unit, blx_fft. A job names a link's window
in the sample buffer. The feed reads the 32 window samples of each antenna on consecutive
cycles, scales them by the stream's gain, derotates them with tracking's NCO and streams them
into a radix-2^2 single-path delay feedback core. The output stage sends the null and pilot bins
raw to the channel estimator as they leave the core, then a block exponent, then the 20 data
bins as 16-bit mantissas. A second read lane hands tracking the raw samples of the cyclic prefix
and the window tail. The unit takes a new job every 32 cycles per antenna with no gap, and it
never stalls.

The numbers below use the job's arrival cycle a, the cycle in which trk_fft_job_valid is high.

Jobs and offers
---------------

The scheduler may grant a job only in a cycle in which fft_sched_ready is high (an offer). The
job then reaches the unit from tracking 1 to 4 cycles later (GRANT_LATENCY_MAX = 4, a parameter
of blx_fft). The scheduler grants one job per offer: after a grant it waits until it has seen
fft_sched_ready low before it grants again.

The feed holds one running job and one waiting job. fft_sched_ready is high while no job waits
and the running job has at most 4 read requests left, counting the one of the current cycle. A
job granted in the first such cycle therefore arrives in time to start reading in the cycle after
the running job's last read, whatever the grant latency, so back-to-back jobs read without a gap.
An idle unit keeps fft_sched_ready high. The offer drops in the cycle after a job arrives,
because the job either starts reading or waits, and the unit cannot tell earlier that a grant was
made. fft_sched_ready is low while init_busy is high, and the first offer after a reset or the
context clear is made in the first cycle in which init_busy is low.

A job arriving more than 4 cycles after the last cycle with fft_sched_ready high, or while another
job waits, is a protocol error and is flagged by an assertion. The descriptor is kept whole in a
four-entry queue and leaves on the exponent beats of the job.

Window read
-----------

The main lane reads on tile client 0. For antenna A it reads stream k (single build) or 2k
(diversity build) of link k, and for antenna B stream 2k+1. Sample i of the window (i = 0 to 31)
has the count

   c(i) = win_start + shift + i

where win_start is job.win_start_a or job.win_start_b and shift is the fine-timing shift
(-2 to +2). The tile address is c(i) mod 128. The requests of one antenna are made on 32
consecutive cycles, the first at a + 1 for a job that finds the lane free, and antenna B follows
antenna A without a gap.

When a pass ends, the CP lane reads that antenna's 20 raw samples on client 1 while the main
lane reads the next pass. Since a link has at most one job in the FFT path and a job's two
antennas use different streams, the two lanes never read one tile in the same cycle. With
bs = win_start + 2 (the body start under the hop's offset, without the fine shift), the CP
samples are:

======== =================== ==========================
index    count               use
======== =================== ==========================
0 to 9   bs - 10 to bs - 1   cyclic prefix and before
10 to 19 bs + 22 to bs + 31  window tail
======== =================== ==========================

bs + 31 is the sample that closed the window, and no read of either lane goes past it. The CP
beats leave on fft_trk_cp on 20 consecutive cycles from a + 36 for antenna A and from a + 68
for antenna B. last is set on index 19 of the job's final antenna.

The ingest goes on writing while the lanes read. Within the input limits a job is admitted with
16 samples of its window in hand (scheduler section), which even with the 8-sample burst last
more than 500 cycles, far longer than the reads. Above them the ingest can reach the window during the reads, for example when a job
was admitted near that limit and its streams deliver half a sample per cycle. Each lane
therefore checks every request, in the cycle before the read, against ingest_count of every
stream of the job, and makes it only while every count is at most win_start + 119. The oldest
sample a job reads is bs - 10 = win_start - 8, so that sample stays intact through the read even
when one more sample arrives in between. Once a check fails, the job's remaining requests on both
lanes are left out and zeros take their place, in the core and in the CP beats. The job keeps its
timing, and the feed marks it lost:

* every CP beat from the first failed check on has lost set, and the job's last CP beat always
  carries the outcome,
* the exponent beat of the job's final pass carries it in fft_exp_job.lost. Earlier passes show
  lost clear.

The last check of a job is that of its final CP read, made at a + 51 in the single build and
a + 83 in the diversity build, so the outcome is settled 30 cycles before the final exponent beat
(a + 81 and a + 113). The equalizer and the demapper turn a lost job into a dropped symbol (output
section). Tracking's grant path sets lost clear in every job it sends.

Gain and derotation
-------------------

blx_gain_derotate is also used by each acquisition engine. It takes one sample per cycle and
returns it exactly 6 cycles later (LATENCY = 6), and its inputs must come from flops. For a
sample with I and Q in 12-bit two's complement, an unsigned Q4.8 gain G and a 24-bit phase P:

1. The gained sample is g = sat12(floor((x G + 128) / 256)) for each of I and Q.
2. The angle index is A = (floor(P / 2^14) + bit 13 of P) mod 1024, so the phase is rounded to
   the nearest 1/1024 of a turn, halves up.
3. C = round(2047 cos(2 pi A / 1024)) and S = round(2047 sin(2 pi A / 1024)). The hardware keeps
   a 256-entry quarter-wave table of 12-bit entries and builds every quadrant from it, and the
   values are the same.
4. The output is

   I' = sat12(floor((g_I C + g_Q S + 1024) / 2048))

   Q' = sat12(floor((g_Q C - g_I S + 1024) / 2048))

   which is g exp(-j 2 pi A / 1024) with a gain of 2047/2048.

sat12 clamps to -2048 and 2047. Note that a full-scale sample turned by 45 degrees saturates,
because its magnitude is up to 2896.

In the feed, sample i of both antennas is turned by the phase P(i) = nco_phase + i nco_inc mod
2^24, and the gain is cfg.gain_a for antenna A and cfg.gain_b for antenna B.

FFT core
--------

blx_fft_core computes Y[k] = sum y[n] exp(-j 2 pi k n / 32) with no scaling. The samples of a
pass enter in natural order on 32 consecutive cycles, and the bins leave on 32 consecutive
cycles in bit-reversed order, so output position p carries bin k = bitrev5(p) mod 32, where bin
numbers -16 to -1 sit at 16 to 31. The first bin leaves 40 cycles after the first sample enters.
Passes may follow each other with no gap or any gap, because every delay line shifts on every
cycle and drains by itself.

The arithmetic is exactly the following decimation in frequency on an array v[0..31] that
starts as the input. A butterfly pass of span D replaces, in every block of 2D entries, the
pair (v[m], v[m + D]) by (v[m] + v[m + D], v[m] - v[m + D]). With -j set, the later entry of the
pair is first multiplied by -j in every odd block of 2D entries.

================ ====================================================== ============
step             operation                                              output width
================ ====================================================== ============
1                butterflies, D = 16                                    13 bits
2                butterflies, D = 8, with -j                            14 bits
3                v[i] times W32^e with e = (i mod 8) (i4 + 2 i3)        15 bits
4                butterflies, D = 4                                     16 bits
5                butterflies, D = 2, with -j                            17 bits
6                v[i] times W32^(4e) with e = (i mod 2) (i2 + 2 i1)     17 bits
7                butterflies, D = 1                                     18 bits
================ ====================================================== ============

Here i4 to i1 are the bits of the position i. Output position p then holds Y[bitrev5(p)].

A twiddle W32^e = c - j s uses 16-bit coefficients c = round(16384 cos(2 pi e / 32)) and
s = round(16384 sin(2 pi e / 32)). The product of v = re + j im is

   re' = floor((re c + im s + 8192) / 16384)

   im' = floor((im c - re s + 8192) / 16384)

so W32^0 passes a value unchanged. No step can overflow its width. A butterfly adds one bit, and
after a twiddle step the magnitude of a value is at most that of a sum of 4 (step 3) or 16
(step 6) inputs of magnitude 2896, plus the rounding.

The coefficient table and the derotator's sine table are generated by
scripts/gen_fft_tables.py into rtl/fft.

Block exponent and output
-------------------------

For every pass the output stage sends, in this order:

1. 12 estimation beats on fft_est, one for each null and pilot bin as it leaves the core, with
   the raw 18-bit Y[k] and the bin k as a 5-bit two's complement number,
2. one exponent beat on fft_exp_valid with fft_exp, fft_exp_antenna and the job's descriptor on
   fft_exp_job, in the cycle after the pass's last bin leaves the core,
3. 20 data beats on fft_data in data bin order j = 0 to 19, on consecutive cycles starting two
   cycles after the exponent beat.

The estimation beats come in core order, so bins 0, -16, 4, -4, -14, 14, -15, -11, 13, -13, 11
and 15 in that sequence. With back-to-back passes the estimation beats of the next pass overlap
in time the data beats of the current one.

The exponent E of a pass is the smallest value from 0 to 7 for which every component of the 24
used bins (data and pilots) lies in [-2^(15+E), 2^(15+E)). Since the core output has 18 bits, E
is 0, 1 or 2. A data bin component v becomes the mantissa

   m = sat16(floor((v + h) / 2^E))

with h = 2^(E-1) for E > 0 and h = 0 for E = 0, so the value is m 2^E in raw units. Only the
largest positive values can saturate, by one LSB.

The data bins wait in a ping-pong buffer of 2 x 32 words of 36 bits. A pass writes one half
while the previous half is read, and every data bin is read within 32 cycles of the last write
into its half, so a following pass never overwrites an unread bin.

Timing
------

For a job that finds the main lane free, counted from its arrival cycle a:

=================================== ================ ================
event                               single build     diversity build
=================================== ================ ================
first tile request                  a + 1            a + 1
first sample into the core          a + 9            a + 9
first CP beat                       a + 36           a + 36
first bin out of the core           a + 49           a + 49
exponent beat, antenna A            a + 81           a + 81
last data beat, antenna A           a + 102          a + 102
exponent beat, antenna B            \-               a + 113
last data beat of the job           a + 102          a + 134
=================================== ================ ================

A job that waited for the lane is shifted by its wait. With tracking's grant latency of 3, a lone
single-antenna symbol spends 105 cycles from its grant to its last data bin.

Ports
-----

blx_fft has the parameters NUM_ANTENNAS (1 or 2) and GRANT_LATENCY_MAX (4).

======================== ===== ========================== ===================================
port                     dir   type                       meaning
======================== ===== ========================== ===================================
init_busy                in    1                          context clear running, no offers
trk_fft_job_valid        in    1                          job from tracking
trk_fft_job              in    blx_fft_job_t              window, shift, NCO phase and step
fft_sched_ready          out   1                          offer, held until a job arrives
fft_buf_rd_valid         out   2                          tile read, lane 0 main, lane 1 CP
fft_buf_rd_req           out   2 x blx_tile_req_t         stream and address
buf_fft_rd_data          in    2 x 24                     data 2 cycles after the request
ingest_count             in    32 x 32                    stream counts, for the read checks
fft_trk_cp_valid         out   1                          CP beat
fft_trk_cp               out   blx_cp_beat_t              raw CP or tail sample
fft_est_valid            out   1                          null or pilot bin
fft_est_antenna          out   1                          antenna of the bin
fft_est_bin              out   blx_raw_bin_t              bin number and raw 18-bit value
fft_exp_valid            out   1                          exponent beat
fft_exp_antenna          out   1                          antenna of the pass
fft_exp                  out   3                          block exponent E
fft_exp_job              out   blx_fft_job_t              descriptor of the job
fft_data_valid           out   1                          data bin
fft_data_antenna         out   1                          antenna of the bin
fft_data_bin             out   blx_bin_t                  bin number and 16-bit mantissas
======================== ===== ========================== ===================================

blx_gain_derotate has no parameters.

=========== ===== ===== ==========================================
port        dir   width meaning
=========== ===== ===== ==========================================
in_valid    in    1     sample valid
in_sample   in    24    Q in bits 23:12, I in bits 11:0
in_gain     in    12    unsigned Q4.8 gain
in_phase    in    24    phase in units of 2 pi / 2^24
out_valid   out   1     in_valid delayed by 6 cycles
out_sample  out   24    gained and derotated sample, same layout
=========== ===== ===== ==========================================

Checks
------

The bound checkers in rtl/fft assert:

* a job arrives at most GRANT_LATENCY_MAX cycles after a cycle with an offer, and never while
  another job waits,
* no offer is made during the context clear,
* the two lanes never read one stream in the same cycle,
* every read address is the count of the sample it stands for mod 128, and that count is below
  the stream's ingest_count, so only samples already written are read,
* passes enter and leave the core as 32 consecutive samples in order,
* the descriptor queue never overflows or underflows,
* every data bin is read within 32 cycles of the last write into its half, and a half is never
  written while it is read,
* every exponent beat follows exactly 12 estimation beats of its antenna, and exactly 20 data
  beats of the same antenna follow it from two cycles later.

Verification
------------

Each test has its own reference model written from this section. Expected values never come
from the RTL.

=============== ============================================================================
test            what it checks
=============== ============================================================================
gain_derotate   every rounded angle with full-scale corner samples, angle rounding at and
                below the half step, gain corners (0, unity, 4095, rounding halves), and
                60,000 random cycles with bubbles, bit for bit and at a latency of 6
fft_core        impulses at every position, full-scale and square tones at every bin,
                full-scale constants and alternations, and 400 random symbols at random levels,
                back to back and with gaps, bit for bit against the array model above and
                within 8 LSB of a double-precision DFT
fft             both builds side by side with a behavioural tile model, one grant per offer
                at a random grant latency of 1 to 4, lone jobs and bursts of up to 8
                back-to-back jobs, random shifts, gains, NCO settings and window counts
                across the 32-bit wrap, tones, impulses, square tones and random windows. It
                checks every estimation, exponent, data and CP beat bit for bit, the
                descriptor, the cycle of every job's last data beat, no gap between
                back-to-back jobs, all three exponents, a reset in mid-traffic and the offer
                in the first cycle after the clear. Every read ends exactly at the closing
                sample, so the read checks are tight. Six lone jobs per build lose their
                window during the reads, two of them only in their final CP reads, and must
                carry lost on their last CP beat and final exponent beat, and no other job
                may carry it.
=============== ============================================================================

The fft test runs on the seeds listed beside it. All three tests also run in Verilator.

The unit alone was synthesized for ASAP7 at the slow corner with a 2604 ps clock by
``make synth-units``. These are the synthesis tool's figures before layout:

==================================== =================== ===================
result                               single build        diversity build
==================================== =================== ===================
cells                                18,026              18,370
flops                                3,713               3,823
netlist slack at 384 MHz             +40 ps              +30 ps
failing endpoints                    0                   0
==================================== =================== ===================

Every twiddle and gain product is split into two parts, which meet again in the next stage's
sum. Each part of a gain product is the sum of the sample shifted by the set bits of its half of
the gain. The W32 twiddle registers each coefficient once for the products of each input
component. In the W8 twiddle every coefficient is 0, 16384 or +-11585, so its first stage takes
both input components times +11585 and -11585 and its second stage forms the three sums that the
turns by 45 and 135 degrees need and picks the output by the turn. The worst path of the unit
runs from the job port into the NCO phase step, which in the whole design starts at a register of
tracking. The bin buffer (64 words of 36 bits) is placed on one register-file macro, whose depth
it matches.
