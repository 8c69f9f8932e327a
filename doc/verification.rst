Verification plan
=================

The top-level testbench drives the receiver only through its ports. Its expected values come
from a transmitter model and a reference model written from the specification, and nothing in it
reads the RTL. When a test and the design disagree, the specification decides which one is
fixed.

Testbench
---------

The testbench is a set of plain SystemVerilog classes, with no UVM, so it runs in the simulator
and in Verilator 5.052 alike. Every agent is called from one clocked loop in a fixed order. At
each rising edge the agents first sample the handshakes of that edge and then drive the next
values with nonblocking assignments, which keeps them free of races with the design and with
each other. Tests run in a second thread and reach the agents through tasks and mailboxes.

================= ======================================= =========================================
class             file                                    job
================= ======================================= =========================================
blx_link_tx       dv/tb/blx_link_tx.svh                   transmitter and channel of one link
blx_channel       dv/tb/blx_sample_driver.svh             AWGN and 12-bit quantization of a stream
blx_sample_driver dv/tb/blx_sample_driver.svh             interleaves the streams on TDEST, keeps
                                                          every stream's count and accept cycles
blx_rf_model      dv/tb/blx_rf_model.svh                  RF front end on the retune stream
blx_llr_monitor   dv/tb/blx_llr_monitor.svh               LLR sink with random backpressure
blx_axil_driver   dv/tb/blx_axil_driver.svh               AXI4-Lite master, one write and one read
blx_regs          dv/tb/blx_regs.svh                      register map of the register section
blx_scoreboard    dv/tb/blx_scoreboard.svh                per-link order, count, TUSER, signs and
                                                          latency
blx_coverage      dv/tb/blx_coverage.svh                  the cover points below
blx_env           dv/tb/blx_env.svh                       builds the agents, runs the loop, checks
                                                          the ports around reset
================= ======================================= =========================================

Stimulus
~~~~~~~~

For every hop, a link's transmitter draws a timing offset of -16 to +16 samples and a second
path of up to half the first path's amplitude. The second path has a random phase and a delay of
1 or 2 samples, because the equalizer section requires every tap to lie within -1 to +2 samples of
the hop's timing. A carrier phase is also drawn per hop. The CFO is drawn once per link in parts
per million, so it stays within +-20 kHz over the band and scales with the hop frequency as an
oscillator offset does. Data bits, guard noise and AWGN are hashed from the link, the hop and the
sample count, so a stream's samples do not depend on when they are sent. The SNR is 30 dB.

Offsets are taken against the slot that the receiver schedules. The transmitter runs its own copy
of the timebase (hop generator, drift filter and slot lengths) and starts hop h at the scheduled
base plus the hop's offset. The drift filter needs each hop's search outcome, which is read from
the acq_miss flag of the hop's first packet. A hop with no packet out by its apply point is taken
as a hit.

The channel follows accepted retunes. A stream carries only the signal on the frequency its link
was last tuned to, so a symbol sent before a retune is received whole and one sent after a late
retune is lost.

Every stream is paced by a token bucket of depth 8 that refills at one sample per 64 to 250
cycles, with random gaps on the port. This keeps within the input limit of the numerology section
(T/64 + 8 samples in any T cycles). The two streams of a diversity link share one rate. A link's
stimulus ends at position 380 of its last hop. That point lies between the close of data symbol 6
and the earliest close of symbol 7 at any offset, so the set of closed symbols is known whatever
offset the search found. Streams of links that are not running carry noise.

Every start first writes CFG with the search threshold of 113 that the acquisition section uses
for tests, because a start copies the shadow settings into the first hop.

Checks
~~~~~~

The scoreboard keeps the next expected hop counter and symbol index of every link. Each packet
must be that one, and a gap, a repeat or a swap is reported with both values. For every packet it
checks:

- 4 beats for QPSK, 8 for 16-QAM and 1 for a dropped symbol, with TLAST on the last,
- TUSER constant over the packet, mod16 equal to the hop's setting, reserved bits zero,
- one acq_miss value per hop, and no miss at 20 dB or more after the first three hops,
- zero LLRs with mod16 and acq_miss clear in a dropped packet, and no drop within the limits,
- no LLR of -32,
- the latency from the cycle the symbol's last sample was accepted (the later antenna's in the
  diversity build) to the cycle its last beat was accepted, and
- LLR signs against the sent bits on hops whose retune was accepted before the sync window and
  whose search hit. At most 0.5% may be wrong or zero.

When a test ends, every symbol that closed must have come out.

The RF model keeps its own hop generator per link. Every request must name a running link, the
next hop counter and that hop's frequency, and it must appear after the apply sample of the
previous hop was accepted. For a lone link it must appear within 16 cycles of that sample, where
the timebase section gives 6 at the earliest. A request accepted after 40 or more further link
samples is counted as late.

Around every reset the environment checks that sample TREADY, AWREADY, WREADY and ARREADY are low,
and that the LLR and retune TVALID are low, in reset and up to cycle 34 after rst_n rises.
Once sample TREADY has risen it must stay high. The edge at time zero is not checked, because
from a random start state the reset synchronizer may already read 0, so no reset edge reaches the
flops behind it before the first clock. The exact first accepting cycle is checked by the reset
test. The AXI4-Stream and AXI4-Lite handshakes carry concurrent assertions in the interfaces
(dv/tb/blx_*_if.sv).

Bound probes
~~~~~~~~~~~~

Some corner cases can only be told apart inside the block, so small probes are bound from the
testbench onto unit ports (dv/top/blx_top_probe_binds.sv). They read only the ports that the
unit sections list, and they hand what they see to the tests through blx_probe_pkg. Every probe
counts clock cycles from time zero, as the environment does, and the latency test checks that
the demapper probe's last beats fall in the same cycles as the packets at the LLR port.

====================== ================ =======================================================
probe                  bound to         records
====================== ================ =======================================================
blx_sched_probe        blx_scheduler    jobs on sched_trk_job, completions on
                                        demap_sched_done, the latest FFT offers
blx_admission_monitor  blx_scheduler    admission order and the credit hold, below
blx_hop_probe          blx_hop_seq      every apply strobe on hop_regs_apply
blx_regfile_probe      blx_regfile      link CFG writes and their distance to the link's apply
                                        strobe, with a cover property of a write in that cycle
blx_core_probe         blx_fft_core     the last bin of every run of output bins
blx_demap_probe        blx_demapper     the cycle of every accepted last LLR beat
====================== ================ =======================================================

The admission monitor rebuilds, from the scheduler's ports alone, every link's run of closed
windows with the events they came in, its place in the age order, whether its FFT path, drop
register or search is busy, the intactness of its head from the hop records and ingest_count,
and the output credits. A link counts as a candidate only where all of that is certain, so a
head still in the lookup pipeline, a path freed in the last two cycles, a window within two
samples of the intactness limit or a search between its event and its result leaves the link out.
Every admission is then checked: its job is the link's oldest window, its beats fit the credits,
and no candidate more than two cycles older was waiting. An older candidate that lacked credits
counts as a violation of the credit hold. The monitor also counts the cycles in which the oldest
candidate lacks only credits while a younger one could be served, which is the case the credit
hold exists for.

Reference model
---------------

The expected LLRs come from the project's bit-accurate reference model, blx_ref_rx in
dv/model/ref. The sample driver hands it every accepted sample in acceptance order, and the tests
hand it every settings write and start command as they complete, so it follows sample counts
exactly as the block does. For every packet the scoreboard takes the model's next packet of the
same link and compares TUSER and every beat. A dropped packet takes the model's packet without a
comparison. The check is on by default and is turned off with +BITEXACT=0.

The LLR signs are also checked against the sent bits, which keeps a check that does not depend on
the model.

The equalizer's own output is compared as well, because a 6-bit LLR saturates and can hide an
error in the bins it came from. An interface bound to the equalizer inside the block
(blx_eq_tap_if, bound by dv/tb/blx_eq_tap_bind.sv, so the block gets no new port) captures every
symbol on the equalizer's output to the demapper: its header, and per data bin z in Q3.12 and the
CSI in Q10.6 as the equalizer section gives them. The scoreboard keeps the symbols per link and,
when a processed packet leaves, compares its symbol with the z and CSI of the model's packet bit
for bit, together with the epoch, mod16 and acq_miss of the header. A symbol that never comes out
as a packet, a packet without a symbol, and a run with the model but no bound tap all fail. The tap
also asserts that a symbol's 20 bins come on consecutive cycles under one header, from first to
last.

dv/model/blx_model_pkg.sv holds what the transmitter and the RF model need from the numerology
section (hop generator, drift filter, slot lengths, apply point, constellations, sync and pilots),
with the gain, derotation and FFT core of the FFT section for the self-test.

The environment self-test (dv/top/tb_env_selftest.sv, not part of the regression) checks the
model and the transmitter alone. It compares the hop generator and the drift filter with
dv/tests/cases/hop_gen.txt and timebase.txt, which gen_numerology_cases.py in the same folder
computes independently in Python. It demodulates every transmitted symbol with a double-precision
DFT, compares the FFT model with that DFT over 200 inputs (impulses, full-scale tones and random
levels) and the derotator with its formula. It runs with the simulator and with Verilator, from
the repository root, with the file list dv/top/tb_env_selftest.f.

Tests
-----

Each line of dv/top/tests.txt names a test, its file list, the top module tb_top, a seed and its
plusargs. The test itself is chosen with +TEST.

================ ================================================================ ================
test             what it checks                                                   covers
================ ================================================================ ================
e2e              one link over four hops at 64 to 250 cycles a sample with        invariants, R7,
                 bursts, the first modulation written before start and a new      R11
                 one mid-hop, random backpressure on the LLR and retune streams.
                 Order, count, TUSER, signs and every retune. Also run at 64
                 cycles a sample and in the diversity build.
latency          every link of the build alone in turn at one sample per 64       latency target,
                 cycles, LLR output always ready. The full hops of each line      R9
                 carry every timing offset from -16 to +16 in both modulations,
                 and every sample is delayed by 0 to 4 cycles at random, so the
                 closing samples fall at every phase of the idle FFT's offers,
                 whose spacing the test measures first. Every data symbol against
                 200 cycles, with the minimum and maximum by modulation, offset,
                 offer phase and for symbols 0 and 13. The test fails if an
                 offset, modulation or phase was not reached. With the level
                 offer of the FFT section an idle unit offers in every cycle, so
                 the phase has a single value. It also reports the cycles from
                 the FFT core's last bin of a job to the job's last LLR beat. Run as
                 top_latency, top_latency_middle and top_latency_upper (links 0
                 to 10, 11 to 21 and 22 to 31, seven or eight hops each) and
                 top_latency_div and top_latency_div_upper (links 0 to 7 and 8
                 to 15, ten hops each).
hop_in_flight    four hop-aligned links at one sample per 64 cycles with offsets  corner case,
                 of -1 and -2, so the apply point follows the close of data       R1
                 symbol 13 while its job runs. From the probes, the link's apply
                 strobe must fall between the job's grant and its completion on
                 some jobs, and each such symbol must come out equal to the
                 model's. The test fails if the case is never hit.
shadow_edge      one link, modulation changed by single CFG writes committed      shadow apply,
                 exactly in the link's apply cycle (hops 1 and 4) and in the      corner case
                 cycle before (hops 0 and 3). The write is placed from the
                 apply sample's acceptance, the apply strobe 5 cycles later, and
                 the register file probe confirms where it landed. The write in
                 the apply cycle must take effect at the following apply point
                 and the one before at this one, in TUSER, packet length and
                 CFG_ACTIVE. The test fails unless both cases were hit.
retune_late      the RF model holds the third hop's request until the link has    R7
                 sent 120 more samples. Counted late by the model and by
                 EVENT_COUNT, irq rises after the 40th sample and before the
                 acceptance, clears with the W1C write, later hops are clean.
reset            reset asserted asynchronously in mid-traffic. Ports quiet in     R5, reset
                 reset and in the context clear, a sample beat and a register     requirement
                 write and read waiting at release are taken in cycle 35 and
                 served, SAMPLE_COUNT restarts from 0, CFG_ACTIVE is back to its
                 reset value, then the link restarts and runs three hops.
shadow           modulation and smoothing written early, mid-hop and late in a    shadow apply,
                 hop. TUSER and packet length change exactly at the next hop,     corner case
                 and CFG_ACTIVE is read before and after every apply point.
smooth           16-QAM with smoothing at smooth_shift 4 from the first hop on    equalizer
multi            four links started at random points, each changing modulation    invariants
                 every hop. Both builds.
================ ================================================================ ================

The random initial state run is e2e on three hops, with the simulator's two-state random start
applied to the design. Its options belong to the simulator, so they are not in tests.txt. The run
needs a hook in tools/ that passes them through.

Quality tests
~~~~~~~~~~~~~

These tests measure what the LLR comparison cannot show: the accuracy of the equalized bins
themselves and their CSI in a deep channel null, and the effect of smoothing after a cold search.
They run the model as every other test does, and dv/top/blx_top_quality_tests.svh holds them.

The EVM test runs 8 links over 8 hops at 30 dB, with a second path of amplitude 0.5 at a delay of
1 or 2 samples and a random phase per hop and antenna. Both antennas of a diversity link start on
one boundary. The model keeps every sample the block accepted, and after the run the test writes
each link's samples, start and settings for the float model (dv/model/float/blx_float_rx.py) and
runs it from the simulator. The EVM of the design's own equalized bins (z / 4096 against the sent
point) and the float model's EVM are summed over the same bins of every link.

The pilot-null test gives every hop two paths of amplitudes 1 and 0.99, one sample apart, with the
phase set so that the null falls on one pilot. The pilot changes from hop to hop, so every pilot
gets its turn. At that pilot the channel is 43 dB under its mean power. For this stimulus the CSI
format of the equalizer section predicts, in Q10.6,

.. math::

   \mathrm{csi}(k) = 64 \sum_a \Big( \tfrac{32}{24} \, 10^{\mathrm{SNR}/10} \, |H_a(k)|^2
   + \textstyle\sum_p |C[j][p]|^2 \Big)

with H_a the channel normalized to the first path, 32/24 the ratio of all bins to used bins, and
the second term the noise that the interpolation carries from the four pilots into data bin j.
The data bins next to the null must stay under 4 times this value, and the mean CSI of the bins 8
or more bins away must be at least 4 times the mean next to the null. Two paths of equal strength
halve the normalized sync metric, which then lies close to the search threshold, so this test
counts the misses instead of failing on them. The transmitter follows the search outcomes of the
model, because the search may lock to either path.

The smoothing test after a cold search picks its stimulus first. It draws seeds for a spare
transmitter with the link's number and next session, runs the model's search on the sync window
that seed gives, and keeps the first seed whose cold search leaves 1.7 to 2.5 kHz of CFO. The
block then runs that stimulus three times from reset, with smoothing off and at smooth_shift 4
and 7, 16-QAM at 30 dB over two hops. No data symbol of the cold hop may have more wrong signs with
smoothing than without.

=========== ====================================================================== =============
test        what it checks                                                         covers
=========== ====================================================================== =============
evm         the design's equalized bins against the float model, 16,800 bins, at   accuracy
            most 0.5 dB worse. Both builds.                                        target
pilot_null  a pilot in a 43 dB null on every hop, 16-QAM. Packets and bins against a pilot in a
            the model, CSI next to the null under its bound and under the far      deep null
            bins' mean. Both builds.
smooth_cold a cold search that leaves about 2 kHz, smoothing off, at shift 4 and   equalizer,
            at shift 7, wrong signs compared symbol by symbol.                     smoothing
=========== ====================================================================== =============

Tests under load
~~~~~~~~~~~~~~~~

These tests run every link of the build (32 or 16) at the fastest stated input, one sample per 64
cycles on every stream. Each stream's token bucket starts empty (+ALIGN), so all streams deliver
their n-th sample within one round of 32 cycles. All links start on one boundary and one hop
counter, and the timing offset of a hop is drawn from its hop counter alone (+COMMON_OFFSETS).
Hop-aligned links therefore close their sync windows, every data symbol and the last data symbol
of a hop within the same 32 cycles, which is the case of R1 and R13.

Where symbols may drop, the scoreboard follows the drops through the model (+FOLLOW_DROPS). For
every packet it takes the link's next closed window from the model, skips it for a dropped packet
and processes it otherwise, so the model sees the same feedback as the design. Dropped packets are
compared as well, which checks their hop counter and symbol index against the model's run. A drop
is also held against the intactness rule: when the dropped packet leaves, some stream of the link
must have taken more than 110 samples after the oldest sample the window can need, taken as 10
before its nominal FFT window. Otherwise the window could still have been read. At the end of every
session each window that the model closed must have come out.

============= ==================================================================== ===============
test          what it checks                                                       covers
============= ==================================================================== ===============
load          one link alone over three hops, then a reset and the same start      invariant 1,
              (boundary, hop counter, seed) with the same samples beside every     R1, R13, R6
              other link, hop-aligned from a cold start. A third of the
              neighbours carry noise only with miss_limit 1, so they miss and go
              cold on every hop, a third get a cold restart in every hop, the
              rest run normally. The target's packets must be identical in both
              runs, and every link is compared with the model. Both builds, with
              QPSK in the diversity build.
full_load     every link hop-aligned, output always ready. Every data symbol       latency and
              within 1,500 cycles of its last sample, except the first one after   acquisition
              the start, which also waits for every link's cold search and is      targets, R10
              reported apart. No drop, and no hop whose first data symbol missed
              its search, cold hops included. Both builds.
overflow      one stream fed at 3 cycles a sample from position 150 to 620 of its  R3, corner
              second hop while every other link is at deadline. That link must     case
              drop at least once and the others never. EVENT_COUNT and the
              dropped cause of every link agree with the packets. Every symbol of
              every neighbour that closes from the start of the overflow on must
              leave within 1,500 cycles, and the admission monitor must find no
              fault.
stall         LLR TREADY low from position 100 of the second hop until data        R3, S3, S4,
              symbol 0 is overwritten while symbol 1 is not, then 30 % ready.      S5
              Later low for 960 samples. At least one hop must drop its first
              data symbol and process its second, which must equal the model's
              output with that symbol as the hop's first data job, and the long
              stall must drop at least a slot's worth. Then the output runs at
              10 % ready from position 500 of the fourth hop to 300 of the fifth,
              so credits come back slower than jobs could use them. The
              admission monitor must see the oldest job wait for credits while a
              younger one could have gone, and no admission that breaks the
              credit hold (S4) or the age order.
stop          link A (offset -16) stopped one sample after its data symbol 0       R2, S2
              ended, while the 32 cold searches of the first hop run. Link B
              stopped just after data symbol 5 of its second hop closed, behind
              31 other jobs. Each outputs exactly the windows that closed before
              its stop, goes idle and takes a new start. A start written while a
              link runs, or while packets of a stopped link are still owed, gets
              SLVERR.
cold          a quarter of the links cold restarted at position 600 of the second  R2, S2
              hop, with every link's symbols 12 and 13 queued behind each other.
              The queued symbols equal the model's, STATUS shows the epoch one
              higher after the apply point, and the cold hop follows the model.
skew          diversity build, four links with antenna B 4 samples behind A.       R4, corner
              Later one link's B falls 6 samples further behind: the link must     case
              stop at the sample the model finds, with STATUS skew_error, the
              interrupt and no window after it, until a start with B's boundary
              moved by the lag. Run with +LAG_B=4 (top_skew_div) and +LAG_B=10
              (top_skew_div_lag10), where B's boundary is moved by the lag at the
              first start and the later hold is 10 samples.
skew_one      diversity build, two links whose antenna B carries the signal one    corner case,
              sample behind A on one link and one sample ahead on the other,       R4
              against the same slot bases, offsets 0 on four hops. Every hop
              must be acquired and every packet must equal the model's.
late_symbol   one link with offset +16 on its second and third hop, the RF model   S1
              accepting every request at once, and gain_a changed in the second
              hop. Data symbol 13 of both hops is processed, equals the model and
              has at most 2 wrong signs, so the retune came after its last sample.
acq           every link for 63 hops at 8 dB with offsets drawn per hop within     acquisition
              +-16 samples and CFO within +-20 kHz, no model. At least 2,000 hops  target, R11
              searched, misses listed, hit rate at least 99 %.
============= ==================================================================== ===============

Cover points
------------

=========================================== ====================================================
cover point                                 where
=========================================== ====================================================
every data symbol index in both modulations packet_cg, symbol_by_mod
offsets -16, negative, 0, positive, +16     hop_cg, hits only
slot lengths 639, 640 and 641               hop_cg
apply point after position 639              hop_cg
retune accepted late, and at once           retune_cg
shadow write within 40 samples of apply     shadow_cg
CFG write in the apply cycle and the one    shadow_edge_cg of the shadow_edge test, and
before                                      cover_cfg_write_on_apply in blx_regfile_probe
oldest candidate waiting for credits while  counted by the admission monitor
a younger one could go
LLR TREADY low inside a packet              counted by the LLR monitor
register access in the first ready cycle    counted by the reset test
=========================================== ====================================================

The coverage of each run is printed at its end.

Results
-------

The 22 lines that dv/top/tests.txt held before the corner-case tests were run in the simulator
and all of them pass, so dv/known_failures.txt is empty. The lines of the latency sweep, the
corner cases, overflow, stall and both skew lags were then run one at a time with
`make test TEST=<name>`, and all of them pass. The figures below for those lines and for
full_load are from these runs. The testbench with the tests under load also builds in Verilator
5.052 (--binary --timing --assert), where stop and stall were run and pass, and so does the
testbench with the probes, where shadow_edge, hop_in_flight, stall and top_latency (links 0 to
10) were run and pass.
The random initial state run was not repeated with the tests under load.

Every packet of every run was identical to the model's, dropped ones included.

============================================== =========================== ===========================
measure                                        single build                diversity build
============================================== =========================== ===========================
lone-link latency, target 200 cycles, every    150                         185
link, offset, modulation and offer phase
(top_latency lines)
FFT core's last bin to the last LLR beat, lone 58                          61
link (top_latency lines)
worst latency, all links finishing together,   1,111                       1,115
target 1,500 cycles
first data symbol after a start under 32 (16)  1,111                       1,115
cold searches, reported apart
hops with their first data symbol equalized    96 of 96, no drop           48 of 48, no drop
under full load
target link alone and under load               35 of 35 packets identical  35 of 35 packets identical
overfed stream (3 cycles a sample)             5 of 35 dropped, 0 on the   \-
                                               31 neighbours
neighbours' worst latency during the overflow, 1,082 over 620 symbols      \-
target 1,500 cycles
stall over data symbols 0 to 2, then 960       682 dropped, 15 hops with   \-
samples                                        symbol 0 dropped and 1
                                               processed
acquisition at 8 dB, 63 hops on 32 links       2,016 of 2,016 (100 %)      \-
oldest job waiting for credits while a younger 1,789 cycles, no violation  \-
one could go, at 10 % ready (top_stall)        in 2,016 admissions
jobs with their hop boundary between grant and 12, all equal to the model  \-
completion (top_hop_in_flight)
CFG writes in the apply cycle and in the cycle 2 and 2, each applied where \-
before (top_shadow_edge)                       the interface says
antenna B one sample behind and one ahead      \-                          4 of 4 hops acquired on
(top_skew_one_div)                                                         each, 49 of 49 packets
                                                                           equal to the model
============================================== =========================== ===========================

With random backpressure on the LLR output a lone diversity symbol took up to 201 cycles, which
does not count against the target because it assumes the output is ready.

Run times in the simulator, four runs at a time on a shared machine, were 8 to 48 seconds for each
line and 59 to 145 seconds for top_acq_8db (2.6 million cycles), depending on the machine's load.
Each line of the latency sweep simulates about 3 million cycles and took 2 to 2.5 minutes with
one other run beside it, and up to 7 minutes on the shared machine at its busiest.

Quality results
~~~~~~~~~~~~~~~

The quality tests were run with ``make test`` in the simulator, one line at a time. Every
equalized symbol and every packet of the evm and pilot_null runs was identical to the model's.

================================================ ======================== ========================
measure (test)                                   single build             diversity build
================================================ ======================== ========================
EVM of the design's equalized bins at 30 dB,     -25.68 dB, float model   -30.20 dB, float model
second path 0.5, 16,800 bins (evm), target       -25.69 dB                -30.23 dB
within 0.5 dB of the float model
mean CSI next to a 43 dB pilot null              2,376 (prediction 3,320) 4,519 (prediction 6,640)
(pilot_null)
highest CSI next to the null over its prediction 1.60                     1.46
mean CSI 8 or more bins from the null, over the  14.2 dB                  11.5 dB
mean next to it (pilot_null)
hops that missed their search in the null        4 of 16                  6 of 16
channel (pilot_null)
wrong LLR signs in the null channel, 16-QAM      21 of 12,320             25 of 10,640
(pilot_null)
================================================ ======================== ========================

The CSI next to the null stays below the prediction, because a residual CFO leaks signal into the
null bins next to bins -12, -1, 1 and 12 and raises the noise estimate. The far bins mostly sit
at the 65,535 limit of the CSI format. Two equal paths also disturb the search's CFO estimate. In
the diversity run a cold search left -5.5 kHz (hop 3062 of link 13), and data symbols 0 to 3 of
that hop carry 22 of its 25 wrong signs. Warm searches in this channel were off by up to 2 kHz.

In the smoothing test the cold search of the picked stimulus left -1,706 Hz. The design still
smooths against the stored pilots without the common phase step, and data symbols 1 to 5 of the
cold hop got 33 wrong signs in all at smooth_shift 4 and 48 at smooth_shift 7, where smoothing off
got none. The test is listed in dv/known_failures.txt until the design follows the equalizer
section.

Run times in the simulator were 15 to 25 seconds a line with the machine lightly loaded.
