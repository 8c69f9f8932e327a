Numerology and slot timing
==========================

This section fixes the air interface as the receiver sees it: the symbol and slot layout, where
every window and event sits in a slot, the hop generator, and the known sync and pilot values.
The other datapath sections build on it, and the transmitter model of the testbench follows it.

Streams, links and rates
------------------------

The block runs on one clock of 384 MHz, exactly 250 cycles per sample of one stream at the
nominal rate of 1.536 MS/s. There are 32 input streams. The single build has 32 links of one
antenna each, and link k owns stream k. The diversity build has 16 links, and link k owns
stream 2k (antenna A) and stream 2k+1 (antenna B).

Every stream counts its accepted samples in a 32-bit counter that wraps. The count of a sample is
the counter value before it is accepted, so the first sample after reset has count 0. All
comparisons of counts are made on the 32-bit difference, read as a signed number.

The guarantees of the block hold while every stream delivers no more than one sample per 64
cycles on average, and, over any interval of T cycles, no more than T/64 + 8 samples. Faster
input is accepted and written, but windows may then be dropped. In the diversity build the two
streams of a link must stay within 8 samples of each other, measured as the difference of their
slot positions.

Symbols and bins
----------------

A symbol is 40 samples: an 8-sample cyclic prefix and a 32-sample body. The FFT bins are
numbered k = -16 to 15, and bin k sits at FFT index k mod 32. The receiver's transform is

.. math::

   Y[k] = \sum_{n=0}^{31} y[n] \, e^{-j 2 \pi k n / 32}

Bins -12 to -1 and 1 to 12 are used (24 bins). All other bins, DC, -16 to -13 and 13 to 15, are
null (8 bins). The pilots sit at bins -11, -4, 4 and 11, with the values +1, +1, +1 and -1 on
every symbol. The other 20 used bins carry data, and data bin j = 0 to 19 is, in order:

   -12, -10, -9, -8, -7, -6, -5, -3, -2, -1, 1, 2, 3, 5, 6, 7, 8, 9, 10, 12

Constellations
--------------

QPSK carries bits 2j and 2j+1 on data bin j. Bit b0 = 2j sets the in-phase sign and bit
b1 = 2j+1 the quadrature sign:

.. math::

   X = \frac{(1 - 2 b_0) + j (1 - 2 b_1)}{\sqrt{2}}

16-QAM carries bits 4j to 4j+3 on data bin j, b0 and b1 on the in-phase axis and b2 and b3 on the
quadrature axis, each pair Gray coded:

.. math::

   X = \frac{(1 - 2 b_0)(1 + 2 b_1) + j (1 - 2 b_2)(1 + 2 b_3)}{\sqrt{10}}

so that the level is +1 for 00, +3 for 01, -1 for 10 and -3 for 11. A data symbol carries 40 bits
in QPSK and 80 in 16-QAM. The LLR of a bit is positive when 0 is the more likely value.

Sync symbol
-----------

The sync symbol is a fixed 40-sample symbol with the usual cyclic prefix. Its body carries a QPSK
value on each even used bin and nothing on the odd used bins or the null bins:

=========== ==== ==== ==== ==== ==== ==== ==== ==== ==== ==== ==== ====
bin          -12  -10   -8   -6   -4   -2    2    4    6    8   10   12
=========== ==== ==== ==== ==== ==== ==== ==== ==== ==== ==== ==== ====
real part     +1   +1   -1   +1   -1   -1   +1   -1   +1   +1   +1   +1
imag. part    +1   -1   +1   -1   +1   +1   +1   +1   +1   +1   -1   +1
=========== ==== ==== ==== ==== ==== ==== ==== ==== ==== ==== ==== ====

Each value has a squared magnitude of 2, so the 12 bins carry the same power as the 24 unit
bins of a data symbol and the sync symbol keeps the signal level of the slot. Because every
occupied bin is even, the body repeats after 16 samples, and the cyclic prefix continues the
repetition. The whole 40-sample symbol is therefore two and a half periods of one 16-sample
sequence, which is what lets the search measure the CFO without a bias from the channel
(acquisition section). The body's peak-to-average power ratio is 3.75 dB.

The values were taken from all QPSK sequences on these bins (``scripts/sync_body_search.py``).
Among those whose 16-sample body keeps its largest part within 1.3 times its rms, and whose
complex conjugate correlates with it by less than half at every shift (a real sequence turned by
a fixed phase would correlate fully, and an image would then add to the sync), they give the
smallest correlation with the body moved by two subcarriers, which is what a cold search's
hypotheses of -2 and +2 see. Three other sequences tie with the same figures.

The engines correlate with the first 13 samples of one 16-sample period. The quantized reference
they use is a constant table, given with the acquisition section. What the guard symbol carries
sets how often the search's sidelobe 16 samples early can win, which the acquisition section
gives for a silent guard and for one at the signal's level.

Slot layout
-----------

A hop slot is 16 symbols: the guard symbol, the sync symbol and data symbols 0 to 13. Positions
in a slot are counted from 0, the first sample of the guard symbol, and a link's position is
derived from its sample counts and the slot base (the count of position 0) of each of its
streams. In the diversity build a link reaches a position when its later stream reaches it.

=============================== ==========================================
item                            positions
=============================== ==========================================
guard symbol                    0 to 39
sync symbol, nominal            prefix 40 to 47, body 48 to 79
sync window                     32 to 95 (64 samples)
data symbol d, nominal          prefix 80 + 40d to 87 + 40d, body 88 + 40d to 119 + 40d
data symbol d, offset o         body 88 + 40d + o to 119 + 40d + o
FFT window of data symbol d     86 + 40d + o + s to 117 + 40d + o + s
=============================== ==========================================

The sync window covers the sync body at every lag L from -16 to +16, where the body starts at
position 48 + L. The offset o of a hop is the lag that its search found, or 0 when the search
missed. The fine-timing shift s of tracking lies between -2 and +1 and is described with
tracking. A shift of +2 would put the cyclic-prefix correlation of the late hypothesis past the
sample that closed the symbol, so tracking stops at +1.

A window closes when the sample at its last position is accepted. The sync window closes at
position 95. Data symbol d closes at position 119 + 40d + o, its own last sample, so the FFT
window, which ends 2 - s samples earlier, never needs a sample after the one that closed it.
No reader ever reads a sample after the one that closed its window.

Data symbols close only once the hop's search outcome is known, because their positions depend
on o. When the outcome arrives after a data symbol's last sample, the symbols already past their
last sample close together in one event, in symbol order.

Hop boundary and apply point
----------------------------

The slot of hop h is L_h samples long, normally 640, and the next slot's base is the current
base plus L_h. The hop is handed over at the apply point, the acceptance of position

   max(L_h - 1, 639 + o_h)

so that a hop with a positive offset keeps its settings, its frequency and its digital gain until
its last data symbol has closed. At the apply point, and in this order within one cycle:

1. the hop counter advances and the hop generator steps,
2. the link's shadow configuration is copied to the active set and recorded for the new hop,
3. the retune request for the new hop is made pending, and
4. the record of the hop just ended becomes the previous hop.

The guard symbol keeps the next sync window clear of the retune. With o_h = +16 the retune
is issued at position 15 of the new slot, 17 samples before the earliest sync window sample.

Drift filter
------------

The timebase follows slow timing drift with a filter state f in units of 1/16 sample, a signed
10-bit value that is 0 at start. A hit with offset o updates it as

   f := f + ((16 o - f) >>> 3)

where >>> is an arithmetic shift (rounding towards minus infinity). A miss leaves f unchanged. At
each apply point the length of the new hop's slot is chosen from f: L = 641 and f := f - 16 when f
is 8 or more, L = 639 and f := f + 16 when f is -8 or less, and L = 640 otherwise. A hit's update
therefore first moves the slot after its own. A search is always centred on the slot the timebase
schedules, never on the last hop's measured offset, so offsets that jump between -16 and +16 from
hop to hop stay inside the search.

Hop generator and frequencies
-----------------------------

Each link has a 32-bit hop generator state g. Start loads it from the seed, with a seed of 0
replaced by 1. The generator steps once when the link starts and once at every apply point:

.. code-block:: text

   g := g ^ (g << 13)
   g := g ^ (g >> 17)
   g := g ^ (g << 5)
   freq := (g[31:16] * 40) >> 16

The frequency index freq lies between 0 and 39, and frequency i is 2402 + 2i MHz. The hop counter
is 16 bits and wraps. Start loads it, and it advances by one at every apply point, so the first
hop after a start has the loaded value.

Limits that verification needs
------------------------------

================================================ ==================
limit                                            value
================================================ ==================
fastest average input per stream                 1 sample per 64 cycles
burst above the average, per stream              8 samples
skew between a diversity link's streams          8 samples
timing offset range searched                     -16 to +16 samples
fine-timing shift range                          -2 to +1 samples
================================================ ==================
