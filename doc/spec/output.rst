Soft demapper and LLR output
============================

The demapper (blx_demapper) turns each equalized data bin into CSI-weighted max-log LLRs, packs
them ten to a 64-bit beat and writes the beats into a 64-beat output FIFO, from which the LLR
stream is served. Dropped symbols from the scheduler are written into the same FIFO as one beat of
zero LLRs. The datapath never waits for the stream: the scheduler reserves FIFO space for every
symbol at admission, and we return one credit per beat read.

Ports
-----

====================== ===== ================ ==================================================
port                   dir   type             meaning
====================== ===== ================ ==================================================
init_busy              in    1                context clear running
mmse_demap_valid       in    1                equalized bin, 20 consecutive cycles per symbol
mmse_demap_first       in    1                on data bin j = 0
mmse_demap_last        in    1                on data bin j = 19
mmse_demap_hdr         in    blx_sym_hdr_t    link, epoch, hop, symbol, mod16, acq_miss
mmse_demap_bin         in    blx_eq_bin_t     z (re, im, signed Q3.12), csi (unsigned Q10.6)
                                               and the erased mark
sched_demap_drop_valid in    1                dropped symbol waiting
sched_demap_drop_ready out   1                the dropped symbol is written in this cycle
sched_demap_drop       in    blx_drop_t       link, hop and symbol of the dropped symbol
demap_sched_credit     out   1                one beat was read from the FIFO in the last cycle
demap_sched_done_valid out   1                the last beat of a processed symbol is written
demap_sched_done_link  out   5                its link
demap_stats_valid      out   1                decision error of a processed symbol
demap_stats_link       out   5                its link
demap_stats_err        out   16               decision error energy, below
demap_stats_lost_valid out   1                the beat of a lost symbol is written
demap_stats_lost_link  out   5                its link
m_axis_llr_*           out   \-               LLR stream, see the interface specification
====================== ===== ================ ==================================================

LLRs
----

A bin has the equalized value z and the CSI rho. The equalizer is a one-tap MMSE, so
z = rho / (rho + 1) x + noise, where x is the transmitted point at unit average power and rho is
the post-equalizer SNR. The max-log LLR of a bit is rho times the difference of the squared
distances from the unbiased value y = z (rho + 1) / rho to the nearest point with the bit at 1 and
the nearest point with it at 0. Multiplying through by rho removes the bias without a divide: in
terms of u = (rho + 1) z every distance difference is linear in u, and the 16-QAM inner/outer
threshold moves from 2d on y to 2 d rho on u, with d = 1/sqrt(10). We work on u throughout.

All values below are integers. ``re``, ``im`` and ``csi`` are the raw fields of the bin, so
z = re / 4096 and rho = csi / 64.

1. u_re = re x (csi + 64) and u_im = im x (csi + 64), exactly (33-bit signed, units of 2^-18).
2. thr = csi x 2591, exactly. 2591 is 2^13 / sqrt(10) rounded to the nearest integer, so thr is
   2 d rho in the units of u.
3. For each bit a metric m, per axis with u = u_re or u_im:

   ============= ===================================================================
   bit           metric m
   ============= ===================================================================
   QPSK b0, b1   u (b0 from u_re, b1 from u_im)
   16-QAM sign   u when abs(u) <= thr, 2u - thr when u > thr, 2u + thr when u < -thr
   16-QAM level  thr - abs(u)
   ============= ===================================================================

   In 16-QAM, b0 (sign) and b1 (level) come from u_re, and b2 (sign) and b3 (level) from u_im.
4. LLR = sat31(floor((m x G + 2^25) / 2^26)), with G = 1448 for QPSK and G = 648 for 16-QAM, and
   sat31 limiting the result to -31 .. +31.
5. A bin with csi = 0, and a bin with ``erased`` set, has all its LLRs set to 0.

G is 8 / sqrt(2) and 8 / sqrt(10) in units of 2^-8, so an LLR of 1 is half a nat in both
modulations. The rounding is half up. The LLR is positive when the bit is more likely 0, and its
value -32 never occurs. Step 5 is needed because with thr = 0 every 16-QAM level is equally near
and the metric would be arbitrary, and such a bin carries no information anyway.

The equalizer sets ``erased`` on a bin that its erasure tests judged hit by interference (the
equalizer section gives the tests). It is set only while the link's erase_en setting is on, so
with erasure off every LLR is as without the feature. An erased bin keeps z and csi, and only
its LLRs change. Its decision and its share of the decision error below are taken as for any
other bin, so the EVM estimate still sees the interference. A burst symbol arrives with all 20
bins erased and becomes a packet of the normal length with every LLR zero.

For example, a 16-QAM bin with re = -1000, im = 3000 and csi = 640 (rho = 10) gives u_re = -704,000,
u_im = 2,112,000 and thr = 1,658,240. The metrics are -704,000, 954,240, 2,565,760 and -453,760,
and the LLRs b0 to b3 are -7, 9, 25 and -4.

Internally the metric is clamped to 24 bits before the multiply. The clamp never changes an LLR,
because any clamped metric already saturates. Before the clamp, the level metric thr - abs(u) is
kept in 32 bits and the 16-QAM sign metric in 33 bits. Both are exact, because thr grows with the
weight. thr - abs(u) is at least -1,979,746,847 (re = -32768 at csi = 65535), and beyond the
threshold abs(2u -/+ thr) is at most 4,129,294,879.

LLR n of a symbol belongs to bit n as the numerology section numbers them: bits 2j and 2j+1 of
data bin j in QPSK, bits 4j to 4j+3 in 16-QAM. The demapper uses mmse_demap_hdr.mod16 of each
bin.

Decision error
--------------

For every processed symbol the demapper reports the energy of the decision error, which link
statistics filters into the EVM estimate. The decision x_hat per axis is the constellation point
on the side of u, in Q3.12: 2896 for QPSK, and in 16-QAM 1295 when abs(u) <= thr and 3886
otherwise, negated when u < 0 (u = 0 counts as positive). The error is

   err = min(65535, floor(S / 2^12)),  S = sum over the 20 bins of (re - x_hat_re)^2 + (im - x_hat_im)^2

so err is the sum of the squared errors in units of 2^-12 (a sum of 20 bins, unsigned Q4.12). The
error is taken on z, not on y, so it includes the MMSE bias, which adds about 1/rho of the noise
term. For an EVM of -30 dB on every bin, err is about 20 x 0.001 x 4096 = 82. demap_stats_valid
pulses one cycle after the symbol's last beat is written.

Beats and TUSER
---------------

LLR i of a symbol goes to beat i / 10, bits 6 (i mod 10) + 5 to 6 (i mod 10), and bits 63:60 are
zero. A QPSK symbol is 4 beats and a 16-QAM symbol 8. TLAST is set on the last beat, and TUSER
(blx_llr_user_t) is the same on every beat of a packet: link, symbol, hop, mod16 and acq_miss from
the symbol's header, dropped and reserved zero.

A dropped symbol is one beat of zero data with TLAST, and TUSER holds the link, symbol and hop of
the drop with dropped set and mod16, acq_miss and reserved zero.

A symbol whose header has lost set (the FFT feed could not read its window intact, FFT section)
is written in the same form. Its bins still pass through the LLR stages, but the packer writes
nothing for them, and the dropped beat is written in the cycle after the last bin leaves the LLR
stages, where the packer would write the last beat. demap_sched_done_valid and
demap_stats_lost_valid pulse with it, and no decision error is reported. The statistics count the
lost symbol as a dropped one from demap_stats_lost_valid. The scheduler reserved the whole packet, so the beats left unused
(3 in QPSK, 7 in 16-QAM) are returned as extra demap_sched_credit pulses, one in each later cycle
in which no beat is read. The demapper accepts it
(sched_demap_drop_ready) only in a cycle in which it writes no beat and no packet is partly
written, and writes it in that cycle. A packet is never split on the stream. Between symbols of
back-to-back jobs there are at least 12 such cycles per job.

Output FIFO and credits
-----------------------

The FIFO holds 64 beats in a one-read one-write RAM (blx_ram_1r1w) followed by a two-entry output
buffer that holds the stream steady while TREADY is low. Its entries are TUSER, TLAST and TDATA.
A beat written while the RAM is empty, with no read of it under way and room in the output
buffer, goes straight into the output buffer, and every other beat goes through the RAM, so the
order is kept.
demap_sched_credit pulses in the cycle after each beat is taken on the stream, and in the cycles
that return the unused beats of lost symbols, so the scheduler gets every reserved beat back
exactly once. The scheduler never has more than 64 beats reserved, so a write
always finds room, and a checker asserts it.

demap_sched_done_valid pulses in the cycle the last beat of a processed symbol, or the beat of a
lost one, is written into the FIFO. From then on the scheduler may admit the link's next symbol, and any feedback of the symbol
(common phase, fine timing) has landed long before. There is no completion pulse for a dropped
symbol, since the drop handshake already tells the scheduler it was written.

Latency
-------

With the FIFO empty, TVALID of the beat that a bin completes rises 8 cycles after the bin's cycle
on mmse_demap_valid: the input register and five pipeline stages for the LLRs, one for the packer,
and one into the output buffer. The last beat of a symbol therefore leaves 8 cycles after bin 19
when TREADY is high. A beat that finds older beats in the RAM takes two more cycles through it.

Reset
-----

Reset clears the pipeline valids, the packer, the FIFO pointers and the credit pulse, so the FIFO
is empty and TVALID low. While init_busy is high the demapper accepts no dropped symbol, and the
scheduler sends no job.

Verification
------------

The unit test (dv/unit/demapper) compares every beat, TLAST, TUSER, completion and error value
with a model that finds, for each bit, the nearest constellation level of each bit value by
distance and forms the max-log difference, rather than using the piecewise forms above. It drives
3,000 symbols of mixed modulation over eight links: random and full-scale z, zero and saturated
CSI, bins exactly on the 16-QAM threshold, constellation points with noise, back-to-back symbols
and random gaps, 140 dropped symbols interleaved, random TREADY, and a stall long enough that the
FIFO fills to 64 beats and the sender waits for credits. A last phase sends about 60 lost
symbols between processed and dropped ones, half of them symbol 13, under backpressure and a
stall, and checks their dropped beats, completions, hop ends and returned credits and that they
report no decision error, and that each of them, and nothing else, pulses demap_stats_lost_valid
for its link. It runs on two seeds. A bound checker of
the LLR stage asserts in every simulation that both metrics equal their exact values.
