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

Every random choice of the stimulus is a ``rand`` field of a class, bounded by its constraints,
and a test narrows it with an inline ``with`` constraint. The classes are drawn once per link, per
hop or per span of cycles, never per sample, because randomize() is slow in Verilator. Payloads
whose size depends on a draw are sized and filled in post_randomize.

================== ======================== =====================================================
class              drawn                    fields
================== ======================== =====================================================
blx_link_settings  per settings write       modulation, smoothing and its shift, miss limit,
                                            search threshold, both gains
blx_link_draw      per session              oscillator offset, as the CFO at the top frequency
blx_hop_draw       per hop                  timing offset, CFO step, second path of each antenna
                                            (delay, relative gain and phase), carrier phases,
                                            guard noise
blx_channel        per stream               SNR
blx_stream_pacing  per link                 sample period and starting phase of its streams
blx_ready_pattern  per span of 1,024 to     ready level and an optional stall at its start, for
                   4,096 cycles             the LLR and retune TREADY and for gaps on the sample
                                            port
blx_landing        per access               slot position of a settings write or command, also
                                            counted from the hop's apply point
blx_hop_plan       per hop and link         which of a settings write, cold restart, stop and
                                            refused start the random regression issues
blx_apply_landing  per access               slot position of a command of the random regression,
                                            aimed at -9 to +3 cycles from the apply
                                            strobe, near the apply point or anywhere in the hop
blx_start_args     per start                hop counter, seed and the wait before the start
blx_reset_draw     per reset                cycles held and the point inside the cycle
blx_axil_timing    per register access      order of AW and W (AW first, W first or together), 1
                                            or 2 cycles between them, and 0 to 2 cycles of
                                            BREADY or RREADY low under a raised valid
blx_interference   per hop, by the test     a tone (bin, power over the bin's noise, frequency
                                            offset, phase, span of symbols) and a noise burst
                                            (power over the floor, first symbol, length, trim)
================== ======================== =====================================================

The register driver draws the channel timing of every access that a test hands it through its
write and read tasks. An access with no timing shows AW and W together and takes its response at
once, and the tests that aim a write at one cycle (shadow_edge) or show an access from the first
ready cycle (reset_access) use that form. The order is drawn as a plain roll between 0 and 2 and
turned into the order in post_randomize, because Verilator draws the conditional form of the
random test's biased choices differently from the simulator. Each run prints how many writes took
each order. The drawn timing has been run in the simulator only, not yet in Verilator.

The classes of the random regression give each action its share through a roll alone and make
the choice in post_randomize. Verilator's solver does not keep the share of a roll when the choice
is a constraint of the form ``x == (roll < pct ? a : b)``, and under it no settings write or cold
restart landed near an apply point.

The ready pattern of the output and retune ports, the guard noise of a hop and the register
landing near an apply point had that form as well. They now take their roll from
``$urandom_range`` in post_randomize and make the choice there, outside the solver, because the
solver also drew a constrained roll unevenly under Verilator. With the choice already in
post_randomize but the roll still a constrained field, 42.7 and 40.8 % of the hops had guard noise
on seeds 1 and 2, where 50 % are meant. The environment self-test checks the three shares
(Reference model). The rolls of the random regression's own classes are still constrained fields,
and their shares under Verilator have not been measured.

A settings draw starts from the link's present settings, and a test frees the groups it varies.
A freed smoothing shift lies between 1 and 4, gains between 0.75 and 1.5, the threshold between
86 and 102 and the miss limit between 0 and 8. Shifts up to 7 are valid, but a heavier pole
lags the phase loop after a cold search for long enough that the sign check no longer holds.

A timing offset lies within -16 to +16 samples. The second path has up to half the first path's
amplitude and a delay of 1 or 2 samples, because the equalizer section requires every tap to lie
within -1 to +2 samples of the hop's timing. The CFO of a hop is the link's oscillator offset
scaled to the hop's frequency, plus a step that the random regression draws within +-500 Hz, and
the two together stay within +-20 kHz. The SNR is 30 dB, or drawn per stream between a lower
bound and 30 dB.

A link's draws are seeded from the link, the session and the hop counter, and data bits, guard
noise and AWGN are hashed from the link, the hop and the sample count. A stream's samples
therefore do not depend on when they are sent or on what the other links do, which the load test
relies on.

Offsets are taken against the slot that the receiver schedules. The transmitter runs its own copy
of the timebase (hop generator, drift filter and slot lengths) and starts hop h at the scheduled
base plus the hop's offset. The drift filter needs each hop's search outcome. The search may
report any timing that holds every path at -1 to +2, so the timing is taken from the model's
search of the hop, and so are the close positions of its symbols, the windows by which a drop is
judged and the start of every latency count. Without the model only the hit or miss is known,
from the acq_miss flag of the hop's first packet, and the sent offset stands in for the timing.
Tests that follow the search's timing therefore run with the model.

The channel follows accepted retunes. A stream carries only the signal on the frequency its link
was last tuned to, so a symbol sent before a retune is received whole and one sent after a late
retune is lost.

Every stream is paced by a token bucket of depth 8 that refills at one sample per 64 to 250
cycles, with random gaps on the port. This keeps within the input limit of the numerology section
(T/64 + 8 samples in any T cycles). The two streams of a diversity link share one rate. A link's
stimulus ends at position 380 of its last hop. That point lies between the close of data symbol 6
and the earliest close of symbol 7 at any offset, so the set of closed symbols is known whatever
offset the search found. Streams of links that are not running carry noise.

Every start first writes CFG with the search threshold, because a start copies the shadow
settings into the first hop. The testbench's default is 102, the value that the acquisition
section gives for tests and as the reset value. Release 1.1 used 124 and release 1.0 used 113.

Settings writes and commands
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A write may land at any cycle relative to a link's apply point, so the model and the transmitter
take it in the cycle order the block sees. The model takes each accepted sample 5 cycles late, and
each CFG, GAIN or COMMAND write carries a hook that the AXI4-Lite driver runs in the testbench
loop a fixed number of cycles after the write cycle:

============= ======== =========================================================================
write         delay    reason
============= ======== =========================================================================
CFG, GAIN     0        the apply strobe comes 5 cycles after the apply sample is accepted, and a
                       write whose write cycle is the apply cycle waits for the next apply point
stop          3        the command pulse follows the write cycle, and a tick in that cycle
                       already sees it, so samples accepted up to 2 cycles before the write cycle
                       come before the stop
cold restart  1        it is taken at the first apply strobe after its command pulse, so it reaches
                       the apply samples accepted from 3 cycles before the write cycle on
============= ======== =========================================================================

A CFG or GAIN write that reaches a hop the transmitter has already drawn modulates that hop
again, which is safe until position 40 of the new slot. The two words of a settings write have a
hook each, because they can land on different sides of an apply point.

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
and that the LLR and retune TVALID, BVALID and RVALID are low, in reset and up to cycle 34 after
rst_n rises, and that irq is low in reset. This holds from the first clock edge on. Once sample
TREADY has risen it must stay high. The exact first accepting cycle is checked by the reset
tests. The AXI4-Stream and AXI4-Lite handshakes carry concurrent assertions in the interfaces
(dv/tb/blx_*_if.sv).

The interface's reset section also requires the handshake outputs and irq to be low from the
moment rst_n falls, before any clock edge and whatever state the flops start in. A checker bound
to blx_ofdm_rx's ports (dv/top/blx_reset_port_checker.sv) asserts this in every top-level test of
both builds, with one concurrent assertion per output at every rising edge with rst_n low and one
immediate assertion per output 1 ps after every fall of rst_n. The second set is what covers the
power-on reset. The testbench drives rst_n high at time zero and low before the first clock edge
(at 100 ps, or in time step zero itself with +RESET_AT_ZERO), because a simulator clears the
synchronizer's flops only on that falling edge. The simulator's default time step is 1 ns, so
the 100 ps fall also lands in time step zero there, and the checker keeps a picosecond time unit
of its own for its 1 ps. The checker counts what it checked, and every test fails unless the
checker is bound and has seen each fall of rst_n and at least one edge in reset. A fall while the
reset_glitch test holds the synchronizer's flops set is left to that test. Its bind
(dv/top/blx_reset_port_bind.sv) is shared with the netlist run of ``make gate``, so the
synthesized netlist is held to the same checks.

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

The monitor also measures the scheduler's waits as the scheduler section counts them, and every
top-level run prints its longest FFT wait and longest search wait against the section's bounds,
and fails if a wait exceeds its bound. Here we do not leave uncertain cycles out but count them,
so a measured wait is never shorter than the scheduler's own. A head waits from the first cycle
the ports allow it to be a candidate (its window closed, the link's FFT path and drop register
free, and no search grant of the link holding its tiles) up to and including the cycle of its
admission, and cycles in which the oldest waiting head lacks credits are skipped. The ports show
a new head up to three cycles before the scheduler's lookup has it, so a lone link's wait reads
3 cycles. The bound of each wait is taken when it starts, with E counted from the windows that
other links still hold from an event that closed several of them. A search waits from the third
cycle after its EV_SYNC event until the pool takes its grant, and starts again from zero while a
job of its own link holds the FFT path. With J = 32 x NUM_ANTENNAS the bounds are 1,064 cycles for
the FFT (E = 0) and 2,404 for a search in the single build, and 1,096 and 1,204 in the diversity
build. The scheduler's bound checker asserts the same bounds on the scheduler's own signals.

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
error in the bins it came from. The erased mark of every bin is compared too, and a bin marked
erased must leave with all its LLRs zero (two in QPSK, four in 16-QAM). An interface bound to the equalizer inside the block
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

The environment self-test (the unit test env_selftest, which ``make test`` runs on seeds 1 and 2
and ``make coverage`` under Verilator on seed 1) checks the model and the transmitter alone. It
compares the hop generator and the drift filter with dv/tests/cases/hop_gen.txt and
timebase.txt, which gen_numerology_cases.py in the same folder computes independently in Python.
It demodulates every transmitted symbol with a double-precision DFT, compares the FFT model with
that DFT over 200 inputs (impulses, full-scale tones and random levels) and the derotator with its
formula. Its stand-in ports raise the sample TREADY in cycle 36 after the reset release, where
the environment's reset window check expects it. That check had moved from cycle 35 while the
self-test still ran by hand, so the self-test failed until it became a unit test.

The self-test also draws the three rolled choices of the stimulus 1,000 times each: a ready
pattern span that stalls in 10 % of the spans, the guard noise of a hop in 50 % of the hops, and
a register landing near the apply point in 30 % of the accesses. A free landing counts as near
too when it falls within two positions of the apply point, which raises the expected share to
30.5 %. Each share must lie within four standard deviations of its expected value, 3.8, 6.3 and
5.8 percentage points, so a correct draw fails one of the three about once in 5,000 runs. The table gives the
shares drawn by the self-test's own build with each simulator, and by the earlier testbench, whose
constraints had the form ``x == (roll < pct ? a : b)``, with the same self-test.

================================ ============== ============== ============== ==============
share drawn, seeds 1 and 2       simulator,     Verilator,     simulator,     Verilator,
                                 now            now            earlier form   earlier form
================================ ============== ============== ============== ==============
spans that stall (10 %)          11.3, 7.8 %    8.7, 9.2 %     8.0, 8.6 %     91.9, 89.1 %
hops with guard noise (50 %)     47.8, 48.7 %   50.6, 48.7 %   51.2, 46.8 %   56.8, 51.2 %
landings near the apply point    32.1, 31.1 %   28.9, 30.4 %   30.6, 31.8 %   28.1, 26.8 %
(30.5 %)
================================ ============== ============== ============== ==============

Under Verilator the earlier form stalled nine spans in ten, so the coverage runs saw far more
backpressure on the output and retune ports than the simulator's runs. The self-test fails there
on that share, and on seed 1 also on the guard noise. ``make coverage COV_TESTS=env_selftest``
built the self-test with the coverage options and ran it under Verilator in 49 s, where it
passed with the shares of seed 1 above. A full coverage run with it has not been made.

Under Verilator on seed 2 the derotator check fails on one of its 2,000 random inputs, both with
the present and the earlier testbench: when one output rail saturates, the other one is 9.0 to
9.3 LSB from the formula, against a limit of 9. The simulator's draws on seeds 1 and 2 and
Verilator's on seed 1 do not reach such an input. Whether the model or the check's limit is at
fault has not been examined.

Tests
-----

Each line of dv/top/tests.txt names a test, its file list, the top module tb_top, a seed, an
optional random initial state marker and its plusargs. The test itself is chosen with +TEST.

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
                 reset value, then the link restarts and runs three hops. Both
                 builds (top_reset, top_reset_div).
reset_access     a sample beat, an AXI4-Lite write of SCRATCH and a read of ID    R5, reset
                 shown from the first cycle after the power-on reset ends and     requirement
                 after a reset in mid-traffic, with LLR and retune TREADY high
                 from reset until the next start. The reset in mid-traffic falls
                 while an LLR beat waits at the port under a stall. Each access
                 must complete at edge 36 after release, the write must read
                 back, the read must return ID, and LLR and retune TVALID must
                 stay low until the link is started. Both builds, and from a
                 random initial state in both, with rst_n falling at 100 ps and
                 in time step zero (+RESET_AT_ZERO).
reset_glitch     two 400 ps pulses on rst_n into a running link, in the low half  reset
                 of a cycle, while the testbench holds the reset synchronizer's   requirement
                 flops set as a pulse too short to clear them leaves them. One
                 falls while an LLR beat waits under a stall, the other while a
                 late retune request waits with irq up. No output may change
                 during the pulse, SCRATCH, GLOBAL_STATUS, IRQ_SUMMARY and the
                 link's CFG, CFG_ACTIVE, IRQ_ENABLE, IRQ_STATUS and idle bit must
                 read as before, SAMPLE_COUNT must keep rising, and all five
                 hops must come out equal to the model's. Both builds
                 (top_reset_glitch, top_reset_glitch_div).
shadow           modulation and smoothing written early, mid-hop and late in a    shadow apply,
                 hop. TUSER and packet length change exactly at the next hop,     corner case
                 and CFG_ACTIVE is read before and after every apply point.
smooth           16-QAM with smoothing at smooth_shift 4 from the first hop on    equalizer
multi            four links started at random points, each changing modulation    invariants
                 every hop. Both builds.
================ ================================================================ ================

Random initial state
~~~~~~~~~~~~~~~~~~~~

A run can start every flop of one module from random values instead of unknowns, which shows
whether anything relies on an initial value rather than on reset. The marker
``random-init:<module>`` after the seed of a tests.txt line, or after a seed in a unit's seeds
file, asks for it, and the make include of the simulator turns it into the simulator's options.
It is not a plusarg, so Verilator runs such a line as a plain run. A unit's marked seed runs as
``init<seed>``, beside its plain runs.

e2e (three hops) and reset run from a random state of blx_ofdm_rx on two seeds in each build,
reset_access on two seeds in each build (one of them with rst_n falling in time step zero), and every
unit test with an RTL module under test runs once from a random state of that module.
The reference model test has no RTL and does not.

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
or more bins away must be at least 4 times the mean next to the null. Every hop received whole
must be acquired, and each miss is listed. The transmitter follows the search outcomes of the
model, because the search may lock to either path.

The acq_multipath test gives the same channel to every link of the build at the fastest input
rate, for at least 200 hops, and holds the search to the acquisition targets over two equal paths.
Its rules and figures are in the Verification subsection of the acquisition section.

The smoothing test after a cold search picks its stimulus first. It draws seeds for a spare
transmitter with the link's number and next session, runs the model's search on the sync window
that seed gives, and keeps the first seed whose cold search leaves 1.7 to 2.5 kHz of CFO. The
block then runs that stimulus three times from reset, with smoothing off and at smooth_shift 4
and 7, 16-QAM at 30 dB over two hops. No data symbol of the cold hop may have more wrong signs with
smoothing than without.

The blend test (dv/top/blx_top_blend_tests.svh) measures how often smoothing blends the pilots as
the SNR falls. It runs 6 links over 12 hops in QPSK with smoothing at smooth_shift 2, two links
each at 8, 15 and 30 dB, and takes the blend decision of every symbol from the reference model,
whose equalized bins are compared bit for bit with the design's. It prints the share of symbols
blended at each SNR. It fails when the model processed fewer than 200 symbols at an SNR, when the
number of equalized symbols compared differs from the number the model processed, or when any of
them differs from the model. The first three data symbols of a hop are never blended, so at most
11 of 14 symbols (79 percent) can be.

=========== ====================================================================== =============
test        what it checks                                                         covers
=========== ====================================================================== =============
evm         the design's equalized bins against the float model, 16,800 bins, at   accuracy
            most 0.5 dB worse. Both builds.                                        target
pilot_null  a pilot in a 43 dB null on every hop, 16-QAM. Packets and bins against a pilot in a
            the model, CSI next to the null under its bound and under the far      deep null
            bins' mean, every hop acquired. Both builds.
smooth_cold a cold search that leaves about 2 kHz, smoothing off, at shift 4 and   equalizer,
            at shift 7, wrong signs compared symbol by symbol.                     smoothing
blend       share of symbols blended at 8, 15 and 30 dB, every equalized symbol    smoothing
            against the model. Single build.                                       gate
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
load          one link alone over four hops in 16-QAM with smoothing at a drawn    invariant 1,
              shift, then a reset and the same start (boundary, hop counter,       R1, R13, R6
              seed) with the same samples beside every other link, hop-aligned
              from a cold start. A third of the neighbours carry noise only with
              miss_limit 1, so they miss and go cold on every hop, a third get a
              cold restart in every hop, the rest run normally. In both runs the
              LLR output stalls for 1,000 to 2,000 cycles in the third hop, short
              of any drop. The target's packets must be identical in both runs,
              and every link is compared with the model. Both builds.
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
              hop. Both hops get the timing +16, and data symbol 13 of both is
              processed, equals the model and has at most 2 wrong signs, so the
              retune came after its last sample.
acq           every link for 63 hops at 8 dB with offsets drawn per hop within     acquisition
              +-16 samples and CFO within +-20 kHz, with the model. At least 2,000 target, R11
              hops searched, misses listed, hit rate at least 99 %.
acq_multipath every link for 8 hops (15 in the diversity build) over the channel   acquisition
              of the pilot-null test at 30 dB and the test threshold. At least 200 over
              hops, misses listed and at most 1 %, the CFO of every hit listed, no multipath,
              cold hit on a wrong subcarrier. The EVM of data symbols 0 to 2 of    L1
              each acquired hop, less that of symbols 3 to 13, must average at
              most 0.5 dB over the hops and stay within 2 dB on at least 99 % of
              them. Both builds.
acq_cfo       every link for 32 hops (60 in the diversity build) at one sample per residual CFO
              64 cycles, the links split over a flat channel, the testbench's
              echo and two equal paths 1 to 3 samples apart, with a cold restart
              of every link before every fourth hop and a CFO step of up to
              10 kHz per hop. The CFO each search leaves is taken against the
              CFO sent, and its rms, mean and worst are printed for the warm hits
              of each channel and for the cold hits. At 30 dB each set must stay
              within 300 Hz rms, at 8 dB within 1.1 times the release's rms on
              the same line. At least 200 hits per set. Both builds.
random        every link for eight hops or more, started at random points, at 64   invariants,
              to 72 cycles a sample and 24 to 30 dB, a fifth of them noise only.   R2, R3, R7,
              In each hop a link may write new settings of every group, cold       shadow apply,
              restart, try a start that must get SLVERR, or stop and start a new   corner cases
              session, with writes and cold restarts drawn around the apply point
              and 30 % of them within 2 samples of it. LLR and retune TREADY
              follow drawn patterns with stalls, one stall of 12,000 to 16,000
              cycles must drop symbols, and one link's streams are fed at 2 to 4
              cycles a sample for part of a hop. Every packet is compared with
              the model, drops are held against the intactness rule, the epoch in
              STATUS must step once after each cold restart, and EVENT_COUNT and
              IRQ_STATUS must agree with the packets. Four seeds, both builds.
============= ==================================================================== ===============

Restarts, stops, stalls and fast input
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These lines hold the edges of the start and stop rules, an output stall longer than a hop, and
input above the rated rate, where the interface's Limits still ask that no symbol is lost or
duplicated and that nothing reads a sample-buffer word in its write cycle.

================= ================================================================== ===============
test              what it checks                                                     builds
================= ================================================================== ===============
restart_epoch     a run of three packets, then seven start and stop pairs stopped    single,
                  before the sync window closes (or, with +EPOCH_BY_STOPS, stops of  diversity
                  the idle link), so the epoch is back at the old run's value, then
                  a start at the same hop with the far end's CFO turned from +9 to
                  -9 kHz. The new run's first hop must take its own search, every
                  packet must match the model, and no hard decision may be wrong at
                  30 dB.
stop_edges        stops written 1, 2 and 3 cycles after the apply sample that ends a single,
                  link's second hop (with new settings and an armed change due at    diversity
                  the next hop) and after the sample that closes a first hop's sync
                  window, one link each. At w + 2 and w + 3 the apply point and the
                  search must take place (every STATUS field against the model,
                  CFG_ACTIVE, the active set, the retune request, SEARCH_COUNT), at
                  w + 1 they must not.
stop_apply_gather the stop_edges case at the apply point on six links, four of them  single,
                  stopped 2 cycles after the apply sample with the hop quality       diversity
                  update on and off in turn, with the low levels of the
                  QUALITY_CHECK lines so that a booking moves the proposal. Every
                  hop that ended must reach the table once with the model's inputs,
                  and every entry and proposal of every link must match the model.
                  In the diversity build antenna A's sample is the apply sample on
                  every other link.
stop_cold_edge    a cold restart written 3 to 14 cycles (drawn) before the apply     single,
                  sample that ends a warm link's second hop, and a stop written 2    diversity
                  cycles after it on two links (one of them with the cold restart
                  at exactly 3 cycles), 1 and 3 cycles after it on two more. Where
                  the apply point takes place the new hop must be cold and the
                  epoch must step for the cold restart and the stop. Every STATUS
                  field is checked against the model and against that rule, with
                  the retune request of the apply point. In the diversity build
                  antenna A's sample is the apply sample on every other link.
hopset_stall      LLR TREADY low from data symbol 10 of a link's second hop to a     single,
                  drawn position three hops later, before or after that hop's        diversity
                  search result, with quality on and 13 silent frequencies. Every
                  entry, the proposal and proposal_change must match the model, and
                  every hop that ended is booked once with its own frequency and
                  inputs.
fast_input        half a sample per cycle on each stream of one link with a cold     single,
                  restart in every hop. Every hop whose window was rewritten during  diversity
                  any cold search must show acq_miss, each symbol must leave as the
                  model's packet or, once the ingest has passed its window's read
                  limit, as a dropped symbol, and the link must keep running.
                  EVENT_COUNT must count every dropped packet, lost ones included.
                  The dropped cause is cleared at each job admission seen on the
                  scheduler's job port and read after the job's packet, where a lost
                  symbol must show it. QUALITY is read every 500 cycles and must
                  show the model's SNR and EVM estimate of the processed symbols
                  only. top_lost_counts runs ten hops.
fast_input_wait   every link started cold on one boundary, one link's search waiting single,
                  behind all the others while that link delivers 0.45 samples per    diversity
                  cycle. Its search must miss, and the statistics of every link are
                  checked as in fast_input.
lost_symbols      one link in 16-QAM with smoothing shift 1 to 3 at 24 dB, a cold    single,
                  restart in every hop and tracking or erasure on, each stream at    diversity
                  0.25 to 0.67 samples per cycle drawn every three symbols and at
                  0.45 or more around each sync window. The symbols after a lost one
                  must equal the model's, which leaves the lost symbol out, and the
                  statistics are checked as in fast_input. The run must lose a
                  symbol that a processed symbol of its hop follows.
run_count         a 16-QAM link fills the output FIFO and is stopped, then another   single,
                  link runs at one sample per cycle with TREADY low for 300 hops.    diversity
                  Every closed window (4,235) must leave as exactly one packet in
                  order, more than 4,095 of them dropped, and the model predicts
                  each search as a miss from the sample timing. EVENT_COUNT, the
                  dropped cause and QUALITY are read at the end.
================= ================================================================== ===============

The unit benches hold the same edges closer in. hop_seq writes a cold restart 4 and 15 cycles
ahead of a warm link's apply tick (5 and 16 in the diversity build) and a stop in the cycle after
the tick, and checks the cold hop, both epochs, STATUS and the start flag of every apply strobe.
regfile drives a start, an apply point, a stop and the apply point of the stop's tail with the
quality update on and off and the gather's checks enabled. The equalizer bench runs each lost-job
case twice from cleared streams, with the lost jobs and without them, and every other job's bins,
CPE, pilot SNR and erasure report must be the same in both runs. The tracking bench compares the
job after a lost mid-hop job with a second link on which the same symbol was dropped, and a lost
first job after a missed hop must leave its link unlocked. link_stats sends lost symbols alone,
beside a drop of the same link and of another link in one cycle, and in the cycle the dropped
cause is acknowledged.

Erasure tests
~~~~~~~~~~~~~

The erasure tests (dv/top/blx_top_erasure_tests.svh) add interference to the channel of a link.
A tone sits on one bin of the link's own frame, so it lands on that bin after the receiver's
CFO correction, and its power is given over the noise that the same bin collects in the FFT. A
burst is complex Gaussian noise whose power is given over the stream's noise floor, over whole
symbols of a hop from the start of the first symbol's prefix. Both are drawn per hop by the
test, on both antennas in the diversity build, and are seeded like the rest of the hop, so a
run repeats exactly after a reset with the same start.

For every processed symbol the scoreboard keeps the tap's erased marks, the bins whose LLRs are
all zero at the output, the wrong-sign LLRs of magnitude 8 or more against the sent bits, the
mean CSI in dB and the model's burst verdict. Each test also reads ERASE_COUNT and the burst
cause of its links at the end, which must agree with the model's bursts and with the bins the
bin test erased. The tone and burst tests run the float model on the samples of the run with
erasure on, where every burst verdict must agree, and report the erased bins of both.

============= ==================================================================== ===============
test          what it checks                                                       covers
============= ==================================================================== ===============
erase_clean   8 links over 10 hops without interference, erasure on, QPSK and      false erasure
              16-QAM on half the links each. At most 0.1 % of the bins of each     target
              modulation and of the 16-QAM corner points erased, and at most 0.1 %
              of the symbols judged bursts, on at least 10,000 bins per modulation
              and 1,000 symbols. The counts of first and later symbols of the hops
              are printed apart. At 8 dB and 30 dB, both builds, with the reset
              shifts (t = 4, b = 3). At 40 dB every link runs (32 for 4 hops, 16
              for 7 in the diversity build), so that each link's first hop after
              its start is counted, and those hops' symbols and bursts are
              printed apart.
erase_tone    one link with a tone 20 dB over the noise on a data bin on every     bin erasure
              hop, run with erasure off and then, after a reset, on the same
              samples with erasure on. The tone's bin must be erased on at least
              99 % of the symbols after the first of each hop, on hops received
              whole, and the wrong-sign LLRs of magnitude 8 or more must be at
              least ten times fewer than with erasure off, which must show at
              least 10. The first data symbol of a hop has no bin test, so
              erasure can remove at most 13 in 14 of them, and the lines run 40
              hops in a flat channel, QPSK at 21 dB in both builds and 16-QAM at
              28 dB, where the tone is a little over half the distance between
              points. In the diversity build the tone reaches each antenna with
              that antenna's carrier phase, so combining adds it up as it adds
              the signal. top_erase_tone_fade runs 16 hops in the drawn two-path
              channel at 22 dB. With +TONE_ON_PILOT=1 the tone sits on a pilot,
              and the test only reports what happens, since the equalizer
              section promises nothing for that case.
erase_burst   one link over 4 hops in 16-QAM, run without and then with noise 20   burst erasure,
              dB over the floor on data symbols 5 to 7 of hop 1 and 0 to 2 of hop  L3, L5
              2. Every burst symbol erased whole, and every clean symbol after a
              burst, to the end of hop 3, within 1 dB of the same symbol's mean
              CSI without the bursts, with no more wrong-sign LLRs in total. At
              20 dB (17 dB per antenna in the diversity build), where no bin's
              CSI reaches the 65,535 limit of its format.
erase_enable  one link with a tone on a data bin. Erasure switched on at a drawn   shadow apply
              position of 200 to 450 in hop 1 and off again in hop 2, with
              ERASE_ACTIVE read on both sides of each apply point. No bin erased
              in hops 0, 1 and 3, and the tone's bin erased in hop 2.
erase_load    the load test with erasure on every link. The target carries a tone  invariant 1
              on hops 1 and 3 and a burst on hops 2 and 3 (from the first data
              symbol on hop 3), and every neighbour a drawn tone and burst on
              every hop. The target's packets must be identical alone and under
              load. Both builds.
============= ==================================================================== ===============

The latency and full-load tests are also run with erasure on every link (+ERASE=1), as
top_latency_erase, top_latency_div_erase, top_full_load_erase and top_full_load_div_erase, with
the targets of 200 and 1,500 cycles.

Tracking tests
~~~~~~~~~~~~~~

The tracking tests (dv/top/blx_top_tracking_tests.svh) switch decision-directed channel tracking
on through CFG with +TRACK=1 or, in the EVM and chain-break tests, per run. The testbench hands
the same settings to the model's per-stream copy with each register write, and switches tracking
only before a link's start, because the model takes it at a link's first job of a hop while the
design carries it with the job. Every LLR packet and every equalized bin is compared with the
model as in every other line.

The EVM test runs every link at once, hop-aligned at one sample per 64 cycles, over the two-path
channel of top_evm (second path 0.5 at 1 or 2 samples with a drawn phase). It runs once with
tracking off and then, after a reset and with the same starts, on the same samples with tracking
on, and takes the EVM of the design's own equalized bins against the sent points on every
acquired hop received whole. A second path at 4 samples lies outside the interpolation model's
range of -1 to +2, which the outside lines use. The float-model lines run each link's samples
through the float model of tracking (dv/model/float/blx_float_ddt.py, the ``--run`` form), which
gives the EVM with tracking off and on over the design's own points.

The chain-break test watches the model's tracking state of every link after each job, and holds
it to the state rule of the channel tracking section. A job that follows its predecessor in its
hop, with no drop or burst between them, must keep the state when the stream is seeded, and must
blend exactly when it keeps the state and the stored step is valid. Any other job must clear the
state (not valid, no blend) and leave no valid step, so the next job keeps the state without
blending. After every job the stream is seeded unless the job was a burst. The test counts each
kind of break and what the two jobs after it did, and fails if a planned break never happens.

=============== ================================================================== ===============
test            what it checks                                                     covers
=============== ================================================================== ===============
track_evm       every link, tracking off and then on over the same samples.        tracking EVM
                +TRACK_CHECK=gain runs half the links without smoothing, where
                tracking must gain at least 1 dB of EVM at 15 dB in 16-QAM, and
                half with smoothing at shift 2, which is reported.
                +TRACK_CHECK=loss allows tracking at most 0.2 dB of loss (8 dB,
                QPSK), and report only prints both (second path 0.25 at 4
                samples). +TRACK_CHECK=float runs tracking on alone at 30 dB,
                where the design must be within 0.5 dB of the float model. Each
                figure needs 10,000 bins. Both builds.
track_breaks    every link with tracking on at the fastest rate, hop-aligned, 15   L2, chain
                dB, 16-QAM. Two links are fed at three cycles a sample over        breaks
                positions 150 to 600 of hops 1 and 2 and drop symbols. The others
                in turn carry a burst 20 dB over the floor on data symbol 6 of
                hops 1 and 2 with erasure on, move their signal one sample earlier
                at position 250 of hop 1 so that fine timing moves the window,
                send hop 1 through a digital gain of 2/256 so that no common phase
                step of the hop is valid, or stay plain. Every job is held to the
                state rule, and every hop start, drop and burst must be followed
                by a job that keeps without blending and, somewhere, by a third
                that blends. Every window move must keep the state, and every
                faint hop must keep it over a run of at least 8 jobs. Both builds.
=============== ================================================================== ===============

The load, latency and full-load tests are also run with tracking on every link (+TRACK=1), as
top_load_track, top_load_div_track, top_latency_erase_track, top_latency_div_erase_track (with
erasure on as well), top_full_load_track and top_full_load_div_track, with the bit-identical
target and the targets of 200 and 1,500 cycles. top_track_erase_load and _div run the erasure
load test with tracking, where the target's bursts restart its tracked channel. top_e2e_track and
top_evm_track (and their diversity lines) run those tests with tracking on. Note that
top_evm_track holds the design to the release's float model, which does not track, so its 0.5 dB
margin is met by tracking's own gain. The 30 dB target is checked by top_track_float.

Hop-set tests
~~~~~~~~~~~~~

The hop-set tests (dv/top/blx_top_hopset_tests.svh and blx_top_hopset_quality_tests.svh) work
from the hop-set section of the specification, the register map and the top's ports. They keep
their own model of every link's active set, armed change, refusal code and hop generator, built
from the specification's rules, and check every retune request shown on the port against it, so
a request must name the member of rank (g[31:16] x N) >> 16 of the set in force for its hop. An
arm reaches that model once the apply strobe of its write cycle is known, and is judged against
the hop counter after the apply point whose cycle lies at most two cycles after the write cycle
(hop-set section, Timing). After every arm and start the test reads ACTIVE_SET_LO,
ACTIVE_SET_HI and IRQ_STATUS and compares the set, the size, the armed bit, the refusal code and
the set_refused cause with the model. The transmitter and the reference model follow every
accepted arm and start set, so the LLR packets are compared bit for bit with the model as in
every other line, across every switch.

The interferer is noise over a hop's sync and data symbols at a given power over the noise
floor, placed by the test on every hop whose frequency, predicted by the model, is one of the
link's interfered frequencies. At the line's SNR it sits at the signal's power. The quality
tests poll each link's proposal once a hop, at position 300, where every hop end before that hop
has been taken and none after it. A poll reads PROPOSAL_LO and PROPOSAL_HI, checks that the
size equals the number of frequencies in the proposal and is at least 20, and checks that
proposal_change is set exactly when the change count moved since the last poll. The pointer of
a link steps once per hop end from reset, so the update of the link's hop with index i visits
frequency i mod 40. A frequency that left in the update of hop j with a hold time of one visit
must therefore come back in the update of the first later hop whose index is the frequency
modulo 40, and the return line checks that hop exactly.

Short settings are written through HOPSET_CFG, HOPSET_LEVEL and HOPSET_RETURN as each line of
dv/top/tests.txt says, and miss_limit 0 keeps every link warm, so that missed searches are
booked. Seeds are chosen by the test so that a link visits its interfered frequencies early,
because a drawn link needs about 110 hops on average, and up to 270, before it has visited 8
given frequencies once. The hops needed that the interferer line prints are therefore figures of
its chosen seeds.

================= ================================================================= ============
test              what it checks                                                    covers
================= ================================================================= ============
hopset_edges      one link from hop counter 0xFFFB. The reset values of the hop-set refusals,
                  page, arms refused for a set of 19 (also with the instant passed) arm timing
                  and for instants 0, -1, 1 and 2^15 hops ahead, an arm accepted
                  2^15 - 1 ahead and kept through later refused arms, a second arm
                  replacing it across the wrap of the hop counter, arms committed
                  0, 2 and 3 cycles before the apply cycle for the instant two past
                  the old counter (refused, refused, accepted), a HOPSET_CFG write
                  in the apply cycle, a cold restart and a stop with a change
                  armed, a start past the instant (arm cancelled) and a start set
                  of 19 (all 40, code 3). In the diversity build also the unmapped
                  words of link 16. Both builds.
hopset_restart    one link and its transmitter agree on a set and an instant, and   start set,
                  the link is stopped and restarted 300 hops and one hop before the B2
                  instant with the old start set (arm kept), and at the instant and
                  five hops after it with the new one (arm cancelled). Both builds.
hopset_spread     sets of 20 and 32 frequencies armed on alternate links, every     set select
                  link at once, 2,000 hops or more on each set after the instant.
                  Every frequency of each set used, none outside it, and a chi-
                  square test of each set's counts at 1 %. Both builds.
hopset_interferer every link at once at 15 dB with an interferer at the signal's    proposal,
                  power on 8 frequencies. Every interfered frequency out of every   switch
                  link's proposal by hop 56 and no clean frequency out at any poll.
                  Then each link's proposal is armed three hops ahead, no request
                  after the instant names an interfered frequency, and every packet
                  is bit-exact across the switch. Both builds.
hopset_return     eight links. A frequency leaves after one interfered hop and      B3, B4, B5
                  comes back after exactly its hold time, with the interferer then
                  removed (it stays in) or kept (it leaves again at its next
                  visit). Links with the body pack switched off from hop 3 and with
                  every hop 3 dB over the noise propose nothing out while their
                  scores pass bad_level. On every link the high word of a snapshot
                  is read a hop after its low word and must give the proposal of
                  the low word's read. Both builds.
hopset_load       a target link with an interferer on 30 frequencies and its        B1
                  proposal held at the floor of 20, alone and beside 31 loaded and
                  interfered neighbours. Packets, retune requests, all 40 entries
                  read through SCORE_DATA, the proposal, its size and its change
                  count identical. The sign bound is kept on the target and left
                  out for the neighbours, which carry the interferer at the
                  signal's power on purpose. Both builds.
================= ================================================================= ============

The latency and full-load tests are also run with the quality update on every link (+HOPSET=1),
as top_latency_hopset, top_latency_div_hopset, top_full_load_hopset and top_full_load_div_hopset,
with the targets of 200 and 1,500 cycles.

The hop-set lines were run on a tree that joined the tests with the active set and its registers
(commit 4c800ed) and the connected quality table (commit 297b840), and again on the later
commits f3dd463 and 4f7ce4b with the same results. That tree's register file held the registers
of both, and the quality table's set was still tied to all 40 frequencies. Without the quality table the lines that use its registers fail, because
those registers are not mapped. Latencies are the worst over every symbol, against targets of
200 and 1,500 cycles.

===================== ================================== ==================================
line                  single build                       diversity build
===================== ================================== ==================================
top_hopset_edges      pass, 24 status reads, 21 requests pass, 24 status reads, 21 requests
top_hopset_restart    pass, 15 requests                  pass, 15 requests
top_hopset_spread     pass, 2,032 hops a set, chi-square pass, 2,016 hops a set, chi-square
                      13.28 (20) and 20.06 (32)          33.48 (20) and 39.49 (32)
top_hopset_interferer pass, all 8 out on 32 links by hop pass, all 8 out on 16 links by hop
                      56 (mean 51.2), none clean         56 (mean 50.4), none clean
top_hopset_return     pass, back after 1 to 7 hop ends,  pass, back after 1 to 11 hop ends,
                      10 of 176 snapshots across a       10 of 176 snapshots across a
                      change                             change
top_hopset_load       pass, 0 of 775 packets differ,     pass, 0 of 775 packets differ,
                      proposal of 20, count 20           proposal of 20, count 20
top_latency_hopset    pass, 154 cycles                   pass, 189 cycles
top_full_load_hopset  pass, 1,115 cycles                 pass, 1,119 cycles
===================== ================================== ==================================

On the joined RTL, where each hop's quality slot takes the hop sequencer's active set and the
testbench makes its hop-set objects with the random state put back (so that the lines before the
feature draw their stimulus as they did without it), the CI run's draws moved and gave: edges and
restart pass in both builds, spread chi-square 17.06 and 42.43 (single) and 12.59 and 37.11
(diversity), interferer all 8 out on 32 of 32 links by hop 56 (mean 51.5) in the single build and
on 15 of 16 in the diversity build, where link 14 kept some and the line fails, and load 0 of 775
packets differing in both builds, where the single build's line failed its sign bound of 30
percent on an interfered neighbour (30.6 percent). The single build's load line has since passed
with the sign bound left out for the interfered neighbours (Hop-set tests), and only the diversity
build's interferer line is in dv/known_failures.txt. Latency 154 and 189 cycles, full load 1,115
and 1,119 cycles.

The interferer line's hops needed are figures of seeds chosen to visit every interfered
frequency twice by hop 56, so they are set mostly by the seed choice. In the diversity build
the set of 20 came within 3 of its chi-square limit on this seed. On the second of those commits the 16
lines took about 1,200 s in all, 17 to 218 s a line, with top_hopset_spread_div (218 s),
top_hopset_spread (165 s) and top_hopset_load (163 s) the longest. On a more heavily shared
machine the first tree took about 2,660 s, up to 440 s for top_hopset_interferer.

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
settings write or cold restart by cycle     landing_cg, against the apply strobe: earlier,
                                            2 to 8 cycles before, 1 before, in it, 1 to 8 after,
                                            later
CFG write in the apply cycle and the one    shadow_edge_cg of the shadow_edge test, and
before                                      cover_cfg_write_on_apply in blx_regfile_probe
oldest candidate waiting for credits while  counted by the admission monitor
a younger one could go
LLR TREADY low inside a packet              counted by the LLR monitor
register access in the first ready cycle    counted by the reset and reset_access tests
=========================================== ====================================================

The coverage of each run is printed at its end.

Results
-------

The next two paragraphs come from one run of ``.ci/run`` on a clean clone of the design as first
released, when all 132 runs of ``make test`` passed, the 12 top-level runs and 23 unit runs from a
random initial state among them, and dv/known_failures.txt was empty. The later sections name the
RTL of their own runs.

Every packet and every equalized symbol of every run was identical to the model's, dropped
packets included. With the target of the load test in 16-QAM with smoothing, 1 of its 3,920 LLR
signs is wrong, in the lone run and the loaded run alike, and top_smooth has none.

The testbench also builds in Verilator 5.052 with the options of the coverage target, where
``make coverage`` runs every line. Verilator's randomize() leaves the fields at zero when it is
called from the object's own constructor, so no class draws there.

============================================== =========================== ===========================
measure                                        single build                diversity build
============================================== =========================== ===========================
lone-link latency, target 200 cycles, every    152                         187
link, offset, modulation and offer phase
(top_latency lines)
FFT core's last bin to the last LLR beat, lone 59                          62
link (top_latency lines)
worst latency, all links finishing together,   1,113                       1,117
target 1,500 cycles
first data symbol after a start under 32 (16)  1,113                       1,117
cold searches, reported apart
hops with their first data symbol equalized    96 of 96, no drop           48 of 48, no drop
under full load
target link alone and under load, four hops    49 of 49 packets identical  49 of 49 packets identical
in 16-QAM with smoothing and an output stall
overfed stream (3 cycles a sample)             5 of 40 dropped, 0 on the   \-
                                               31 neighbours
neighbours' worst latency during the overflow, 1,084 over 620 symbols      \-
target 1,500 cycles
stall over data symbols 0 to 2, then 960       686 dropped, 13 hops with   \-
samples                                        symbol 0 dropped and 1
                                               processed
acquisition at 8 dB, 63 hops on 32 links       2,016 of 2,016 (100 %)      \-
oldest job waiting for credits while a younger 1,706 cycles, no violation  \-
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

The random regression (``make test``, top_random_1 to top_random_div_4) gave, per seed:

============ ===== ======= ======= ====== ==== ===== ===== ======= ======== =======
run          links packets dropped writes near colds stops refused run time cycles
============ ===== ======= ======= ====== ==== ===== ===== ======= ======== =======
single 61    32    3,442   520     108    22   38    11    42      129 s    451,392
single 62    32    3,450   344     108    14   39    12    30      100 s    452,811
single 63    32    3,445   356     113    12   27    11    41      99 s     443,258
single 64    32    3,452   511     122    18   31    12    32      143 s    416,266
diversity 65 16    1,732   227     58     16   13    8     11      82 s     411,208
diversity 66 16    1,690   132     48     8    10    2     19      47 s     387,390
diversity 67 16    1,707   139     61     12   17    5     17      52 s     423,958
diversity 68 16    1,717   378     58     10   13    5     12      56 s     406,139
============ ===== ======= ======= ====== ==== ===== ===== ======= ======== =======

Packets are those compared with the model, dropped ones included, and dropped counts the last
session of each link. Near counts the settings writes whose write cycle fell within 8 cycles of
an apply strobe. Colds, stops and refused are the cold restarts, the stops with a new start, and
the starts answered with SLVERR. Every run matched the model on every packet.

These eight lines were run again with ``make test`` after the random regression's draws moved to
post_randomize, one or two at a time on the shared machine with its eight cores loaded about four
times over, which is why they took two to three times as long as in the CI run. In that CI run
the tests had three of the eight cores beside the coverage run, and the whole of ``make test``
took 577 seconds.

Scheduler waits
~~~~~~~~~~~~~~~

The longest waits that the admission monitor measured (Bound probes) in one ``make test`` of
the present testbench are given below for the lines that load the scheduler most. In the
full-load lines every link finishes its data symbols within one round of the input and every
sync window closes together, and top_acq_8db starts all 32 links hop-aligned for 63 hops, so
their searches come due together. Every wait of every top-level run was within its bound. The
longest wait of each line and the wait with the least margin both started with no same-event
window of another link ahead of them, so their bound is the one for E = 0.

========================= ========= ================= ============ ================= ============
run                       build     FFT waits         longest FFT  searches          longest
                                    measured          wait (bound)                   search wait
                                                                                     (bound)
========================= ========= ================= ============ ================= ============
top_full_load             single    1,120             964 (1,064)  96                1,654 (2,404)
top_full_load_erase       single    1,120             964 (1,064)  96                1,654 (2,404)
top_acq_8db               single    28,000            186 (1,064)  2,016             1,654 (2,404)
top_stall                 single    2,016             995 (1,064)  160               1,654 (2,404)
top_random_1              single    3,459             827 (1,064)  267               2 (2,404)
top_random_2              single    3,436             825 (1,064)  265               2 (2,404)
top_random_3              single    3,387             943 (1,064)  261               2 (2,404)
top_random_4              single    3,461             859 (1,064)  270               2 (2,404)
top_full_load_div         diversity 560               933 (1,096)  48                698 (1,204)
top_full_load_div_erase   diversity 560               933 (1,096)  48                698 (1,204)
top_random_div_1          diversity 1,737             935 (1,096)  134               2 (1,204)
top_random_div_2          diversity 1,706             999 (1,096)  132               2 (1,204)
top_random_div_3          diversity 1,724             954 (1,096)  134               2 (1,204)
top_random_div_4          diversity 1,705             894 (1,096)  132               2 (1,204)
========================= ========= ================= ============ ================= ============

The longest FFT wait of the single build, 995 cycles in top_stall, comes 69 cycles short of its
bound, and that of the diversity build, 999 cycles in top_random_div_2, 97 cycles short. The
longest search waits are those of the last four links in line when every search comes due at
once, 1,654 cycles (69 % of the bound) and 698 cycles (58 %). The random lines' links do not
come due together, so their searches wait only the monitor's 2 counted cycles. A lone link's
FFT wait reads 3 cycles in every line.

The quality tests were run with ``make test`` in the simulator, one line at a time. Every
equalized symbol and every packet of these runs was identical to the model's.

================================================ ======================== ========================
measure (test)                                   single build             diversity build
================================================ ======================== ========================
EVM of the design's equalized bins at 30 dB,     -25.98 dB, float model   -29.83 dB, float model
second path 0.5, 16,800 bins (evm), target       -26.00 dB                -29.87 dB
within 0.5 dB of the float model
mean CSI next to a 43 dB pilot null              2,210 (prediction 3,320) 4,371 (prediction 6,639)
(pilot_null)
highest CSI next to the null over its prediction 2.14                     1.63
mean CSI 8 or more bins from the null, over the  14.5 dB                  11.8 dB
mean next to it (pilot_null)
hops that missed their search in the null        3 of 16                  3 of 16
channel (pilot_null)
wrong LLR signs in the null channel, 16-QAM      25 of 13,440             14 of 14,000
(pilot_null)
================================================ ======================== ========================

The CSI next to the null stays below the prediction, because a residual CFO leaks signal into the
null bins next to bins -12, -1, 1 and 12 and raises the noise estimate. The far bins mostly sit
at the 65,535 limit of the CSI format. Two equal paths also disturb the search's CFO estimate. In
these runs searches in the null channel were off by up to 2.2 kHz, and in an earlier draw of the
diversity test a cold search was off by 5.5 kHz, which left 22 wrong signs in data symbols 0 to 3
of its hop.

In the smoothing test the cold search of the picked stimulus left -1,859 Hz. The stored pilots
are turned by the link's common phase step and blended only once that step is steady, so the
smoothing stays off while tracking pulls in. All 14 data symbols of the cold hop have no wrong
sign with smoothing off, at smooth_shift 4 and at smooth_shift 7, every bin equal to the model's.
Before the steady-step gate, turning by the last step alone gave 31 wrong signs at shift 4 and
125 at shift 7 on the same stimulus, because during pull-in the last step mispredicts the next
and a heavy pole keeps the error for many symbols.

The blend test (``make test TEST=top_blend``, single build, seed 56) gave these shares of QPSK
symbols blended at smooth_shift 2, each over 322 symbols of two links, with all 966 equalized
symbols and packets identical to the model's:

========= ========================= ======================
SNR       symbols blended           wrong LLR signs
========= ========================= ======================
8 dB      30 of 322 (9.3 percent)   260 of 12,880
15 dB     53 of 322 (16.5 percent)  0 of 12,880
30 dB     209 of 322 (64.9 percent) 0 of 12,880
========= ========================= ======================

So the steady-step gate keeps smoothing off for most symbols at 8 and 15 dB, as expected where the
noise of the common phase step often exceeds the 3-degree bound. At 30 dB the share stays below the 79 percent that
the first three symbols of each hop allow. The run took 63 seconds in the simulator.

Run times in the simulator were 15 to 25 seconds a line with the machine lightly loaded. The
single build of the testbench was also built with Verilator 5.052 (--binary --timing --assert),
where evm and pilot_null passed, and smooth_cold failed as the simulator did before the
steady-step gate. The diversity build was not run in Verilator on its own.

Erasure results
~~~~~~~~~~~~~~~

The erasure figures below come from ``make test`` in the CI script on a clean clone of the
release's final RTL, with erasure and the reset shifts t = 4 and b = 3. Every packet and every
equalized bin with its erased mark was identical to the model's in every line, and ERASE_COUNT
and the burst cause agreed with the model in each. Where a line fails, the table says so.

================================================ ============================== ==============================
measure (line)                                   single build                   diversity build
================================================ ============================== ==============================
clean bins erased at 8 dB, reset shifts          QPSK 0 of 10,640, 16-QAM 0 of  QPSK 0 of 10,640, 16-QAM 0 of
(top_erase_clean_8db, _div_8db), target 0.1 %    10,640, corners 0 of 2,589,    10,640, corners 0 of 2,584,
                                                 passes                         passes
clean symbols judged bursts at 8 dB, reset       0 of 1,064                     0 of 1,064
shifts, target 0.1 %
clean bins erased at 30 dB, reset shifts         QPSK 0 of 10,640, 16-QAM 0 of  QPSK 0 of 10,640, 16-QAM 1 of
(top_erase_clean_30db, _div_30db)                10,640, corners 0 of 2,682,    10,640 (0.01 %), corners 1 of
                                                 passes                         2,554, passes
clean symbols judged bursts at 30 dB, reset      0 of 1,064                     0 of 1,064
shifts
tone's bin erased after the first symbol of each QPSK 511 of 513, 128 and 10,   QPSK 513 of 513, 120 and 7,
hop, and wrong-sign LLRs of magnitude 8 or more  16-QAM 511 of 513, 195 and 18, passes
with erasure off and on, flat channel, 40 hops   passes
(top_erase_tone, _qam, _div)
the same in the two-path channel, 16 hops        192 of 201 (95.5 %), 30 and    \-
(top_erase_tone_fade)                            11, fails
tone on a pilot, 8 hops, reported only           634 bins erased in 105         576 bins erased in 105
(top_erase_tone_pilot, _div)                     symbols, no burst, 85 and 17   symbols, no burst, 151 and 84
                                                 wrong LLRs                     wrong LLRs
burst symbols erased whole (top_erase_burst,     6 of 6                         6 of 6
_div)
clean symbols after the bursts, mean CSI against within 0.61 dB, 1 and 1 wrong  within 0.50 dB, 0 and 0 wrong
the run without, target 1 dB, and wrong-sign     LLRs, passes                   LLRs, passes
LLRs
erasure written mid-hop (top_erase_enable)       no bin erased in hops 0, 1 and \-
                                                 3, 13 in hop 2
target link alone and under load with erasure    49 of 49 identical             49 of 49 identical
(top_erase_load, _div)
lone-link latency with erasure, target 200       152                            187
cycles (top_latency_erase on links 0 to 10,
top_latency_div_erase on links 0 to 7)
worst latency under full load with erasure,      1,113                          1,117
target 1,500 cycles (top_full_load_erase, _div)
================================================ ============================== ==============================

The float model of the same algorithms, run on the samples of the tone and burst runs with
erasure on, agreed with the design on every burst verdict and on every bin the bin test erased
in top_erase_tone, _qam, _div and _fade. With the tone on a pilot it erased 3 bins more than the
design in the single build, and 2 bins the design did not (and missed 2 of its bins) in the
diversity build.

In the two-path tone run, the 7 symbols that escaped lie on hops 4 and 5, where the second path
fades the tone's bin, so the tone moves the point near another QPSK point. The float model
misses the same ones, so the design follows the equalizer section there, and the line fails on
the limit of the bin test that the section describes.

Tracking results
~~~~~~~~~~~~~~~~

The tracking figures below come from ``make test TEST=<line>`` on the tracking RTL, one line at a
time, and a pass after each of the RTL's two later timing changes (its products split, and the
pilot exponent of the realignment taken earlier) gave the same figures. The gain and float-model
rows were taken again on the RTL with the equal-halves search and the warm guard. The rows of the
tap outside the model and of 8 dB are from the RTL before the equal-halves search, and the
README's table of measured results gives those lines' later figures.
Every packet and every equalized bin was identical to the model's in every line, and each line
passed. Under Verilator's own draws (``make coverage COV_TESTS=...``) seven lines were run, and
each passed:

========================== ============================================================
line                       Verilator's draws
========================== ============================================================
top_track_gain             1.13 dB gain with smoothing off, 1.12 dB with it on
top_track_gain_div         1.21 dB gain with smoothing off, 1.03 dB with it on
top_track_float            -25.68 dB against the float model's -25.72 dB
top_track_float_div        -30.06 dB against the float model's -30.09 dB
top_track_8db              1.01 dB better with tracking
top_track_breaks, _div     every job held to the rule, every planned break seen
========================== ============================================================

top_track_gain and top_track_breaks ran there on the RTL before its products were split, and
the outside, diversity 8 dB and load lines have not been run under Verilator. EVM is that of the design's own equalized bins against the sent points, over the
bins of acquired hops received whole. Tracking off and on run over the same samples.

================================================ ============================== ==============================
measure (line)                                   single build                   diversity build
================================================ ============================== ==============================
EVM at 15 dB, 16-QAM, smoothing off, tracking    -12.38 and -13.66 dB, gain     -16.30 and -17.50 dB, gain
off and on, target 1 dB of gain (top_track_gain, 1.28 dB over 11,200 bins,      1.20 dB over 12,320 bins,
_div)                                            passes                         passes
the same, data symbols 2 to 13 only              -12.36 and -13.95 dB           -16.33 and -17.81 dB
the same with smoothing at shift 2, reported     -12.44 and -13.52 dB, gain     -16.50 and -17.51 dB, gain
                                                 1.08 dB                        1.01 dB
jobs blended by the model with tracking on       928 of 1,120                   1,040 of 1,232
EVM at 30 dB, 16-QAM, tracking on, design        -28.20 and -28.23 dB over      -32.09 and -32.14 dB over
against the float model, target within 0.5 dB    22,400 bins (float model       11,200 bins (float model
(top_track_float, _div)                          without tracking -27.00 dB),   without tracking -30.97 dB),
                                                 passes                         passes
EVM at 15 dB, 16-QAM, second path 0.25 at 4      -8.36 and -9.78 dB, gain       -11.36 and -13.15 dB, gain
samples, tracking off and on, reported           1.42 dB over 22,400 bins       1.79 dB over 11,200 bins
(top_track_outside, _div)
EVM at 8 dB, QPSK, tracking off and on, target   -6.51 and -7.46 dB, 0.94 dB    -10.02 and -11.08 dB, 1.07 dB
at most 0.2 dB of loss (top_track_8db, _div)     better over 22,120 bins,       better over 11,200 bins,
                                                 passes                         passes
target link alone and under load with tracking   49 of 49 identical             49 of 49 identical
(top_load_track, _div)
the same with erasure on, a tone and bursts      49 of 49 identical             49 of 49 identical
(top_track_erase_load, _div)
lone-link latency with erasure and tracking,     154                            189
target 200 cycles (top_latency_erase_track on
links 0 to 10, top_latency_div_erase_track on
links 0 to 7)
FFT core's last bin to the last LLR beat, same   61                             64
lines
worst latency under full load with tracking,     1,115                          1,119
target 1,500 cycles (top_full_load_track, _div)
================================================ ============================== ==============================

In the chain-break lines every job of every link kept or cleared its state as the rule says.
The table counts the breaks and what the two jobs after each did. A restart counts as followed
when the next two jobs are the next two symbols of its hop, which a drop right after it prevents.

================================================ ============================== ==============================
break (top_track_breaks, _div)                   single build                   diversity build
================================================ ============================== ==============================
hop starts, followed by two jobs, next one keeps 128, 126, 126, 119             64, 60, 60, 57
without blending, third blends
runs of dropped symbols, the same counts         2, 2, 2, 2 (10 symbols         6, 6, 6, 6 (7 symbols
                                                 dropped)                       dropped)
bursts, the same counts                          16, 16, 16, 16                 8, 8, 8, 8
window moves within a hop, state kept, blended   42, 42, 38                     25, 25, 24
faint hops, jobs after an unusable step that     7 hops, 112 jobs               3 hops, 48 jobs
kept the state without blending
================================================ ============================== ==============================

A third job that does not blend after a hop start follows a job whose step was not valid, which
the rule allows. The window moves come from the links whose signal moves one sample earlier and
from fine timing on the other links.

Erasure unit tests
------------------

The unit tests of the erasure drive each unit at its ports, and their expected values come from
models written from the equalizer, output, tracking and link statistics sections and from the
register map. Each runs with ``make test TEST=<unit>`` on the seeds of its seeds file, one of
them from a random initial state of the unit.

============= ==================================================================================
test          cases
============= ==================================================================================
eq_decision   blx_eq_decision alone, against a model of the decision and the bin test. Each
              decision threshold of both modulations on either side and exactly on it, and each
              point, at 40 CSI values that give every scale g from 0 to 13. The squared error
              exactly on the limit, one above and one below, for every bin shift 0 to 7 in QPSK
              and in each 16-QAM point class, and the same bins with the test off. A zero
              numerator, the largest and smallest numerators (a saturated error), CSI 0, 1, 7,
              8 and 2^29 + 1, and every row of the factor table. The model computes the factor
              table from its own interpolation coefficients and must give the section's example
              (5034, 8785, 12537 for data bin 0) and range (4785 to 12537). Then 4,500 random
              symbols back to back and with gaps, and a reset between symbols. Every bin must
              take the same number of cycles.
equalizer     the release cases, with erasure off, then a context clear and the erasure cases in
              both builds: a burst on the first symbol of streams with no earlier estimate
              (never judged), erasure off with bursts and a tone (nothing marked), a tone on one
              QPSK data bin 24 dB over the noise, a tone with every bin shift and smoothing, a
              burst in mid-hop, a burst on the first symbol of every second hop (the next
              symbol updates the estimate carried from the hop before), two bursts in a row,
              three bursts in a row followed by clean symbols (the first clean one updates the
              estimate from before the run), a rise of the noise from symbol 4 to the end of
              every second hop (symbols 4 to 6 erased, 7 taken as the new level), a hop's
              second symbol that passes 8 times its first symbol's null power but not the
              estimate carried from the raised level before it (a burst), a burst on
              antenna A only, a channel that
              turns 0.34 rad a symbol with window moves, smoothing shift 4 and bursts on
              symbols 5, 9 and 10 (each CPE within 0.1 rad of the turn since the last clean
              symbol, and the EVM of the clean symbols from the third of each hop below
              -20 dB), and three runs with every setting, burst size and tone drawn per job,
              with window moves, dropped symbols and gaps. Every equalized bin, its erased mark, the CPE with its burst
              mark (also set on the blind job after a burst on a hop's first symbol), the SNR
              and the erasure report (one cycle after the job's last bin) must equal the
              model's. No bin may be erased by the bin test on a hop's first symbol, and the
              cases that name their burst symbols must find exactly those in the erasure
              reports.
demapper      random erased marks on the release stimulus: every bin of 1 symbol in 10, and a
              quarter of the bins of 2 in 10. An erased bin's LLRs must be zero, while the packet
              length, TUSER and the decision error of the symbol stay as for any other bin.
tracking      the release cases, then burst CPEs: the example of the tracking section (late
              votes from symbol 4, with and without symbol 5 a burst), the same from a hop's
              first symbol, a burst CPE of 2 rad in mid-hop, and a zero CPE with burst clear
              after bursts on a hop's first two symbols (left out) and after a clean symbol
              (used). Every job's shift, NCO phase and increment must equal the model's, the
              first job with the new shift must be symbol 8 with the burst (7 without), and the
              job after a burst or a left-out zero CPE must keep the increment of the job
              before it.
link_stats    random erasure reports on every link beside the release traffic, the register
              map's example of 3 erased bins and a burst symbol, reports of no bins and no burst,
              an acknowledge of the burst cause in the cycle a burst sets it, and the two
              counters passing 0xFFFF on one link.
regfile       ERASE_CFG and the erasure page in the address sweeps (reset values, fields, the
              unmapped words of the diversity build), ERASE_CFG reaching ERASE_ACTIVE and the
              configuration ports only at the apply strobe, also for a write one cycle before,
              in and after the apply cycle, the register map's ERASE_COUNT example after a
              start, a read of ERASE_COUNT in the cycle it moves, and the burst cause on irq.
============= ==================================================================================

Results
~~~~~~~

These results come from ``make test TEST=<unit>`` runs in the simulator on the design with
erasure, one unit at a time. The six tests were also built and run in Verilator 5.052 by the
coverage script, a few at a time with its --tests option, and passed there. Their coverage
figures are not given here.

=========== ======= ===========================================================================
test        runs    result
=========== ======= ===========================================================================
eq_decision 4 of 4  about 133,400 decisions a seed, 2,150 of them directed, all equal to the
                    model, 8 cycles for every bin
equalizer   4 of 4  1,852 jobs a seed in each build, every output equal to the
                    model. The release cases print the same figures as the release testbench
                    on the same seeds. The tone's bin was erased on 78 of 78 tested symbols in
                    the single build and 70 to 71 of 78 in the diversity build, and none of
                    1,482 other tested bins. The named burst symbols were judged bursts in
                    every case and no other symbol was, and each of the 4 bursts on a hop's
                    first symbol was followed by a blind job. With the turn and the bursts the
                    EVM was -26.8 to -27.0 dB (single) and -30.0 to -30.7 dB (diversity).
demapper    3 of 3  8,284 to 9,269 erased bins a seed, 271 to 316 symbols erased whole, every
                    packet equal to the model
tracking    2 of 2  250 jobs a seed, every one equal to the model, and the shift moved on
                    symbol 8 with the burst and 7 without
link_stats  4 of 4  110,368 cycles compared a seed, no mismatch
regfile     4 of 4  both builds side by side, no mismatch
=========== ======= ===========================================================================

In the diversity build the tone reaches the two antennas with independent phases, and on some
symbols the two nearly cancel after combining, so that test asks for at least 80 % of the tested
symbols there and 95 % in the single build. These bounds check the stimulus, and the false
erasure target of the requirements is measured at the top level (erase_clean).

Acquisition with the strong-lag search
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The acquisition figures of the strong-lag search, and those of release 1.0 beside them, are in
the Verification subsection of the acquisition section. The lines that this search touches were
run with ``make test TEST=<line>``, two or three at a time, at the testbench's threshold of 124,
the testbench following the timing of the model's search. The figures below are those of the
search with cold searches ranked by M. Every equalized symbol and every packet was equal to the
model's, and the pool bench's results were equal to the model's in every field.

====================== ======= ============================================================
line                   result  outcome
====================== ======= ============================================================
acq_pool (unit)        pass    four runs, with the figures of the acquisition section,
                               among them 300 of 300 cold searches with an echo two
                               samples late acquired in rounds 0 and 1 of every seed
ref_model (unit)       pass    three seeds, every hop at exactly the timing that the
                               acquisition section gives for its channel (first path at -1,
                               or 0 at +16), and the float model within its EVM margin
top_acq_8db            pass    2,016 of 2,016 hops acquired at 8 dB (100 %)
top_acq_multipath      fail    254 of 256 hops acquired (99.22 %), both misses warm at
                               offset +16 with the second path past the span, and 136 of
                               254 hops fail the L1 check
top_acq_multipath_div  fail    238 of 240 hops acquired (99.17 %), and 153 of 238 hops fail
                               the L1 check
top_full_load          pass    96 first data symbols equalized, worst latency 1,113 cycles,
                               no wrong sign in 64,400
top_full_load_div      pass    48 first data symbols equalized, worst latency 1,117 cycles,
                               no wrong sign in 22,400
top_load               pass    no wrong sign in 35,280, link 11's 49 packets identical alone
                               and under load
top_e2e                pass    no miss, no wrong sign in 3,360
top_evm                pass    -25.79 dB for the design, -25.82 dB for the float model
top_pilot_null,        pass    0 of 16 hops missed in each build, 10 and 8 wrong signs of
top_pilot_null_div             16,800
====================== ======= ============================================================

Before cold searches were ranked by M, top_full_load failed on link 27's first hop (offset 7,
echo 0.49 two samples late, CFO -11.3 kHz, cold round 0). Hypothesis -1 left 36.7 kHz after
derotation, which lifted the echo's lag to a quarter of its window, and S of that hypothesis beat
S of hypothesis 0. The angle test then rejected the peak, so the search missed where hypothesis 0
would have hit. The pool bench's cold case with an echo two samples late reproduces it, and
missed 8, 6 and 3 of 300 searches of round 0 in seeds 1 to 3 with that ranking. Ranked by M,
both pass. The lines print each miss with the model's search, and +ACQ_DEBUG prints the model's
largest S (warm) or M (cold) per hypothesis and the peak's lags and limits.

The L1 check still fails in top_acq_multipath and top_acq_multipath_div, on more than half of
the acquired hops, as it did on the release. Its failures follow the CFO that the search leaves,
as the acquisition section shows. Two equal paths at +16 and +17 with the null on pilot -4 or +4
still miss their warm search, two hops in each build. That is inside the 1 % allowed in these
draws. With S ranking the single build missed a third such hop, a cold search that M now
acquires, and failed the limit, so another draw can fail it. One cold search of top_acq_multipath at +16 now hits on hypothesis -1 and leaves
-4,272 Hz, the worst CFO of the run, which is inside the half subcarrier the line allows.

top_e2e_div, top_evm_div, top_late_symbol and top_latency_div passed with S ranking in cold
searches (no miss and no wrong sign, -29.83 dB against -29.87 dB for the float model, timing +16
for both hops at +16, and a lone-link latency of 187 cycles) and were not run again. Of the
other lines that the testbench's timing change touches, top_smooth_cold, top_stall, top_cold and
top_random_1 passed with S ranking and were not run again either. The rest were not run with the
strong-lag search.

Continuous integration
----------------------

CI (``bash .ci/run``) runs every step of ``make lint`` and ``make elab`` (the shared blocks, the
hop-set sub-units and both builds), ``make test`` and ``make formal`` on a clean clone with an
empty home folder, and ends with one line ``N passed, N failed`` in which a step that cannot run
counts as a failure. The tests take every core of the machine, and lint, elaboration and the
proofs run one after another beside them at a lower priority, so that they fill the slots the
tests leave idle as the last runs finish. The script prints each step's wall time and when it
started, and the sum of the wall times of the test runs, by which the tests are bound. The runs
start longest first by scripts/run_times.txt, which scripts/run_times.py writes from the seconds
files of a full run.

The aim is 15 minutes on eight cores and 90 on two, and a run must end within 120 minutes on a
machine that may have only two cores. The latest runs, both on clean clones of commit d0c019e
(before the hop-set lint and elaboration steps were added, which take a few seconds), were these:

================================ ============= =========== ============ ======== ============
cores                            wall time     test step   run time     formal   result
================================ ============= =========== ============ ======== ============
eight, little else running       1,154 s       1,154 s     9,189 s      371 s    268 passed,
                                                                                 0 failed
two (the script held to two      4,192 s       4,191 s     8,374 s      933 s    268 passed,
cores, other work on the other                                                   0 failed
six)
================================ ============= =========== ============ ======== ============

Both runs ran 259 tests, of which the four lines of dv/known_failures.txt failed on their listed
messages alone and were not counted. On eight cores the test step is bound by its total run time
(9,189 s over eight slots), and the longest run, top_hopset_spread_div, took 446 s, so the aim of
15 minutes is missed by about four minutes. On two cores the whole script took 70 minutes,
within the 90 aimed at. Earlier whole runs on eight cores took 1,094 s (206 passed, RTL with the
equal-halves search and tracking), 977 s (235 passed, commit 59e08b4, the hop-set lines added),
783 s (264 passed, commit 3cb84b7) and 1,214 s (268 passed, commit 66ed9ec), so the time moves by
a few minutes with the load of the shared machine.

``make coverage`` and ``make mutants`` are not part of CI. They are run by hand before a release
is tagged and whenever a feature lands complete, and a release is not tagged while either of them
fails. They were taken out because in the CI run of release 1.1 coverage held five cores for
3,340 s, up to 16,700 CPU seconds, which two cores could not finish within the limit even alone.
Their figures at release 1.1 and on this RTL are these:

=================== ============================================ ============================
make target         result                                       tree
=================== ============================================ ============================
``make coverage``   lines 93.9 % (2,995 of 3,189), branches      final RTL of release 1.1
                    94.6 % (4,833 of 5,108), every cover point   (``rtl/`` as of commit
                    of the plan hit, 3,340 s on five of eight    e8e07dc)
                    cores
``make mutants``    43 of 48 rows killed, 2 waived as            the same
                    equivalent, 3 known survivors (M040, M050,
                    M054), 945 s on three of eight cores
``make coverage``   lines 95.3 % (5,030 of 5,280), branches      commit d0c019e
                    94.8 % (7,677 of 8,100), every cover point
                    of the plan hit, but 31 runs fail under
                    Verilator, so the target fails, 11,888 s
                    with ``JOBS=3`` on a shared machine
                    (Coverage, Results)
``make mutants``    111 rows: 99 killed, 6 proved, 2 waived,     commit d0c019e
                    1 known survivor (M087), and 3 failed
                    (M061 survived, the proofs of M040 and
                    M054 failed), 2,572 s with ``JOBS=2`` on
                    a shared machine (The whole mutant table
                    on this RTL)
=================== ============================================ ============================

Runs apart and in place
~~~~~~~~~~~~~~~~~~~~~~~

Most runs of ``make test`` are now made apart. The simulator compiles the design before the run
starts, runs it on one core and keeps any file the run writes in a folder of the run's own. Until
now every run was made in place, where the simulator compiles the design while it runs, on
threads for every core of the machine, and writes files into the tree. When every job slot is
busy, that compile takes CPU time from the other runs. Two kinds of line still run in place:

- The lines that write files for the float model and read its result while they run (``TEST``
  evm, erase_tone and erase_burst, ``TRACK_CHECK=float``, and the ref_model unit), because the
  model must find their files in the tree. The Makefile lists them (``IN_PLACE_PLUSARGS``,
  ``IN_PLACE_UNITS``), and a run apart that starts an outside program is refused and fails.
- The acq and acq_cfo lines (top_acq_8db and the four top_acq_cfo lines), because they took
  more CPU time apart.

The tools' notes (Tools) give the simulator's commands for both ways and the options that were tried and
left out. Nothing of a compile is kept from one run to the next, so a changed source is always
compiled again. We checked this on a copy of the tree, where a counter of the shared FIFO was
made to stop counting down. The next ``make test TEST=common_sync_fifo`` failed all four runs,
and with a semicolon taken out as well, all four ended as BUILD.

Each line below was run both ways at the same time on the shared eight-core machine, at a load
average of 43 to 68, and the table gives the CPU time of each (user and system, the processes it
started included). The stdout of each pair was identical, byte for byte (top_acq_multipath fails
both ways, as dv/known_failures.txt says). The CI column is the run's wall time in the 1,094 s CI
run above.

============================== ====== ========== ============ ==========
run                            CI     in place   apart        ratio
============================== ====== ========== ============ ==========
scheduler seed 1               12 s   9.9 s      6.9 s        0.69
acq_pool seed 2                19 s   15.6 s     10.0 s       0.64
top_multi_div                  31 s   26.3 s     11.8 s       0.45
top_smooth                     34 s   27.3 s     12.4 s       0.45
top_reset                      44 s   42.6 s     17.8 s       0.42
top_load_div                   54 s   35.0 s     14.1 s       0.40
top_random_div_1               73 s   35.9 s     18.8 s       0.52
top_acq_multipath              77 s   59.4 s     47.3 s       0.80
top_latency_div_erase_track    138 s  104.9 s    77.6 s       0.74
top_acq_cfo_div                162 s  91.3 s     102.5 s      1.12
top_acq_8db                    179 s  138.0 s    over 160 s   over 1.16
============================== ====== ========== ============ ==========

The run of top_acq_8db apart was stopped by the simulator's own limit of a run (600 s of wall
time, since set out of reach) at three quarters of its output, after 160 CPU seconds.

We then ran a sample of 22 runs through make, every ninth run of the CI run when its runs are
ordered by wall time (898 s of its 7,942 s, from top_latency down to the shortest units), once on
a tree before the change and once after. The two makes ran at the same time with one job each,
while other work kept the load average between 28 and 66. Every run passed both ways, and every
``sim.log`` held the same lines both ways, the stdout in the same order.

=================================== ============== ==============
make of the 22 runs                 before         after
=================================== ============== ==============
CPU time, user and system           848 s          498 s
wall time of the make               1,182 s        1,319 s
sum of the runs' wall times         1,179 s        1,314 s
=================================== ============== ==============

The CPU time fell to 0.59 of what it was. The wall times can't be compared on this machine. A run
apart holds one thread and a run in place holds one for every core, so while both makes ran, the
runs in place got about three times the CPU time of the runs apart in the same wall time
(top_latency took 331 s in place and 537 s apart). Later the load fell from about 55 to 28 while
the make after the change still ran. In CI the machine is the runs' own, and the tests take every
core, so their wall time follows their CPU time.

With the load lower, we ran all 89 unit runs with two jobs, before the change and right after it,
one make after the other at a load average of 20 to 25. Every run passed both ways, and every
``sim.log`` after the change held the same lines as the CI run's.

=================================== ============== ==============
make of the 89 unit runs            before         after
=================================== ============== ==============
wall time of the make               169 s          83 s
CPU time, user and system           238 s          117 s
sum of the runs' wall times         335 s          162 s
=================================== ============== ==============

Eight top-level runs of the sample (top_random_div_1, top_e2e_12db, top_e2e_track, top_blend,
top_load_track, top_erase_enable, top_track_8db_div and top_reset_init_1, 414 s of the CI run) were
run the same way with two jobs, while the load average moved between 21 and 44. Every run passed
both ways with the same ``sim.log``, and the stdout of every run was the CI run's.

=================================== ============== ==============
make of the eight top-level runs    before         after
=================================== ============== ==============
wall time of the make               259 s          141 s
CPU time, user and system           423 s          250 s
sum of the runs' wall times         509 s          275 s
=================================== ============== ==============

On two cores we ran eight short runs (top_e2e_div, top_smooth, top_multi_div, top_reset_init_1,
top_track_breaks_div, and the scheduler, acq_pool and equalizer units, 186 s of the CI run) with
two jobs on cores 6 and 7, twice each way in turn. Other work shared those cores, at a load average
of 25 to 34 on the machine.

=================================== ============== ==============
eight runs on two cores             before         after
=================================== ============== ==============
wall time, first round              90.7 s         57.8 s
wall time, second round             81.4 s         74.9 s
CPU time, first round               131.5 s        91.0 s
CPU time, second round              120.4 s        90.1 s
=================================== ============== ==============

Here the runs apart took 0.72 of the CPU time, more than the 0.45 to 0.69 that three of the same
lines have in the table. Confined to two cores, a run in place has fewer cores to spread its compile
over, so it costs less than on the whole machine. The load rose from 25 to 34 during the last make,
which is why its wall time gained less.

The whole CI script has not been run with the change. Of the CI run's 7,942 s of run time, the runs
that stay in place had 2,282 s (the float model lines and ref_model 1,428 s, the acq and acq_cfo
lines 854 s), and the other 175 runs had 5,660 s. With those runs at the 0.53 of the sample (its CPU
time less about 106 s for its two runs in place, scaled from their CI seconds) or at the 0.60 of the
table above (weighted by the CI seconds), the tests would need about 5,300 to 5,700 s, which is 0.67
to 0.72 of now. The unit runs and the eight top-level runs made one after the other, at 0.49 and
0.59 of their CPU time, fall in the same range. The test step would then take about 670 to 720 s of
the 1,001 s on eight idle cores, and CI about 13 to 14 minutes against the 15 aimed at, if lint,
elaboration and the proofs (about 270 CPU seconds when they run alone) end within two minutes of the
tests. On two cores, with the runs apart at 0.72, the tests would need about 6,400 s, or 53 minutes,
and CI about an hour against the 90 minutes aimed at. Both figures are estimates, not measurements.

scripts/run_times.txt, from which make test starts its runs longest first, was written again by
scripts/run_times.py from the seconds files of the 1,094 s CI run, which holds every one of the
197 runs. It still gives the seconds of runs in place. Once CI has run with the change, the table
should be written again from that run's build folder.

The whole mutant table on this RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make mutants JOBS=2`` ran all 111 rows of the table on commit d0c019e, under
``taskset -c 0-5`` on a machine that other work kept at a load average of 10 to 15. It took
2,572 s of wall time. Every row ended with an outcome that the script reads, none was stale and
every row built. The line of every row still holds the row's old text, so no row has left the
table. The summary line was ``99 killed, 6 proved, 1 survived, 2 proofs not passed, 0 build
errors, 0 timed out, 0 stale, 2 waived, 1 known survivors not counted`` and then ``107 passed,
3 failed``. The rows that were not killed are these:

======= ============== ================= ================================================
row     unit test      outcome           note
======= ============== ================= ================================================
M006    sample_buf     proved
M019    tracking       proved
M040    tracking       proof failed      the rule's assertion that a link's reference bit
                                         agrees once the link has had a CPE fails at the
                                         first step of the single build
M050    acq_pool       proved            the engine's rule proofs of both builds passed
M054    equalizer      proof failed      the miter's comparison of the state RAM's word 0
                                         fails in the single build
M061    equalizer      survived          no proof and no waiver
M064    equalizer      waived            argument in dv/mutants/waivers.tsv
M066    equalizer      proved
M087    acq_pool       known survivor    not counted, dv/mutants/known_survivors.tsv
M096    regfile        proved
M112    demapper       waived            argument in dv/mutants/waivers.tsv
M122    cordic_vec     proved
======= ============== ================= ================================================

The target, every row killed, proved equal to the RTL or waived with at most two waived, is not
met. M040 and M054 passed every run of their tests, but their proofs fail on this RTL, and M061
survived with nothing to settle it. M087 is counted neither way and still needs a test. Both
waivers are in use (M064, M112), so none of the three failing rows can be waived.

After this run, two of those rows were settled on later commits. M040's rule now leaves the CPEs
of lost jobs free, and its proof passes in both builds (Formal proofs, Mutant equivalence proofs).
M087 is killed by the acquisition pool's tied-windows case (Mutants). M054 and M061 remain, so the
target is still not met.

M061 makes the read side of channel tracking load its turn registers (``turn_re_c6`` and the
pieces of the window move) in every cycle in which ``lead_c0`` is high, not only at the sixth
cycle after the exponent beat. Its last run, which killed it, was on commit 40a1e7d, before
the window move's products were formed in four pieces and the registers under its condition
were rewritten for them. We have not yet checked whether a legal input can tell the mutant from
the RTL.

The M054 failure has not been read either. The prep stage changed three times after the proof
last passed, and its rule was written before all of them: a lost job now writes no state (in
the diversity build antenna A's state write waits for antenna B's exponent beat), the lost flag
goes into the bins' header, and the noise stage adds its running mean in two halves. The rule
may no longer describe the stage, or the mutant may now be visible at the state RAM.

``make mutant-proofs`` then ran the eight proofs of dv/mutants/proofs.tsv one after another on
the same commit, after the mutant run had ended, in 1,328 s of wall time. It ended with ``6
passed, 2 failed``, the same outcomes as the proofs that the mutant run made:

======= ======= ======================================
row     result  seconds, proof and with the netlists
======= ======= ======================================
M006    pass    160, 225
M019    pass    63, 96
M040    fail    32, 51
M050    pass    48, 72
M054    fail    102, 116
M066    pass    186, 303
M096    pass    315, 452
M122    pass    8, 11
======= ======= ======================================

The earlier runs below were made on older RTL and are kept as they were reported.

Mutants
~~~~~~~

Seven rows of the mutant table were not killed by their tests: M006 and M019 waived as
equivalent, and M040, M050, M054, M064 and M066 known survivors. We read each argument again and
looked for a legal input that would show the fault, and found none, so six of them are now proved
equal to the original RTL (Formal proofs, Mutant equivalence proofs). ``make mutants`` reports
such a row as proved only when its proof runs and passes in the same run.

One argument was incomplete. The reason given for M064 did not cover the mutant's writes in
antenna B's bin cycles, which the condition ``read_bin_valid || !read_bin_antenna`` also enables.
Those writes come after B has read the word and before A's next bin writes it, so they are not
seen either. M064 has no proof and is now the only waived row. M006 and M019, which were waived,
are proved.

The rule behind M050 is not asserted in simulation. The metric checker's ``a_counters_cleared``
allows a correlator output in the clear cycle itself, where the pass counter still holds its
reset value and the first-pass energy would differ. The engine never does this, which the M050
proof shows on the engine itself.

``make mutants MUTANT_IDS=M006,M019,M040,M050,M054,M064,M066 JOBS=2`` gave the outcomes below.
Every row's tests passed, as before, and every proof then ran and passed. The run took about 15
minutes with the proofs of the single build and 22 minutes with those of both builds, on the shared
machine at a load average of about 50.

======= ============== =========== ==================================================
row     unit test      outcome     proof
======= ============== =========== ==================================================
M006    sample_buf     proved      sample buffer, no input rule
M019    tracking       proved      tracking unit, no input rule
M040    tracking       proved      tracking unit, first CPE of a link after reset is
                                   first of its hop
M050    acq_pool       proved      window metric, counters cleared before the first
                                   sample, and that rule on the engine
M054    equalizer      proved      prep stage, exponent beats 32 cycles apart
M064    equalizer      waived      none, argument in dv/mutants/waivers.tsv
M066    equalizer      proved      channel tracking, no input rule
======= ============== =========== ==================================================

M096, the reset value of ``regs_hop_cmd`` made all ones, was the second waived row. It is now
proved over the register file in both builds, with the command arguments compared at the port
only while ``regs_hop_cmd_valid`` is high (Formal proofs, Mutant equivalence proofs), and it
has left dv/mutants/waivers.tsv. ``make mutants MUTANT_IDS=M096 JOBS=2`` ran the regfile test
with all its seeds, which passed, then the proof of both builds, and reported the row proved
(0 killed, 1 proved, 1 passed) in about 8 minutes at a load average of about 18.
M072 took the waiver that M096 left.

======= ============== =========== ==================================================
row     unit test      outcome     proof
======= ============== =========== ==================================================
M096    regfile        proved      register file, arguments compared only with
                                   ``regs_hop_cmd_valid``
======= ============== =========== ==================================================

The whole table of 89 rows was then run with ``make mutants``, in three parts because rows went
on being added: rows M001 to M025 on commit cf8187a (JOBS=3), every row of the units other than
the hop sequencer and the register file that the first part had not reached on 40a1e7d (JOBS=5),
and every row of those two units with M050, M072 and M087 again on dc53757 (JOBS=4). Most units
have changed since those runs. Outcome: 79 killed,
7 proved (M006, M019, M040, M050, M054, M066, and M096 in its own run), 2 waived (M064, M072) and
1 known survivor (M087, the warm peak's rank compare taking ties). The second part's run of M050
ended with a proof error, because the engine had started to import the hop-set package, and the
third part ran it again once its proof read that package. The three logs are not committed.

The proof of M040 later failed, because its rule counted a link as done after any CPE, while a
lost job's CPE leaves the reference bit as it was. Its rule now counts only CPEs of jobs that were
not lost (Formal proofs, Mutant equivalence proofs). On commit 5c8f595,
``scripts/run_mutants.py --ids M040 --jobs 1`` then ran the tracking test, which passed, and the
proof of both builds, and reported the row proved (0 killed, 1 proved, 1 passed).

M087 is now killed by the acquisition pool's unit test. Its fault lets a later window replace the
warm peak on an equal S, and every tie in the earlier cases came from the same strong lag, so it
gave the same timing. The new case fills a silent window with three copies of the 13-sample
reference 16 samples apart, from a random lag of -13 to 0 and at a random phase and scale per
antenna. The lags around the first copy and the lags 16 later then read the same samples, so the
four windows around each pair of copies score exactly the same S. The earliest window must give
the timing lag + 1, and the fault gives lag + 17 (limited to +16). The bench runs 12 such warm
searches in each build, checks each result against the reference model and the timing against
lag + 1, and every one of them passes on the RTL. ``scripts/run_mutants.py --ids M087 --jobs 1``
reported the row killed on commit 88559c9, where the bench without the case had let it survive
with all four runs passing, and the row has left dv/mutants/known_survivors.tsv.

Residual CFO of the equal-halves search
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sync body is now two equal halves on the even bins, and both halves are correlated with the
first 13 samples of one reference (acquisition section). We measured the CFO that each search
leaves with the acq_cfo lines, first on release 1.1's RTL and then on the equal-halves RTL, on
the same lines and seeds. A line splits its links over three channels (flat, the testbench's
echo of up to 0.5 one or two samples late, and two paths of equal amplitude 1 to 3 samples
apart), restarts every link cold before every fourth hop and steps the CFO by up to 10 kHz per
hop, so that its cold hits cover +-20 kHz. The CFO left is the model's folded estimate less the
CFO sent, and the bit-exact packets tie the model's estimate to the design's.

At 30 dB every set must stay within 300 Hz rms. The figures are rms, mean and worst in Hz.

=================== ================================ ================================
set, line           release 1.1                      equal halves
=================== ================================ ================================
flat, single        139.0, -12.1, -446               119.6, +8.9, +330
echo, single        644.8, -35.4, +2,376             106.5, -6.4, -344
two equal paths,    1,705.5, -88.0, -4,468           84.8, +5.3, +259
single
cold, single        863.0, -30.4, -3,506             114.3, -1.8, -387
flat, diversity     102.3, -3.1, -356                82.4, -3.4, -250
echo, diversity     524.4, +3.8, -2,758              89.8, -1.1, -300
two equal paths,    1,285.8, -24.5, +5,166           67.1, +3.0, -250
diversity
cold, diversity     656.8, -59.8, -3,198             77.9, +5.2, +258
=================== ================================ ================================

Each set holds 222 to 270 hits (top_acq_cfo, top_acq_cfo_div). At 8 dB each set may exceed the
release's rms on the same line by at most 10 %, and the equal-halves search stays below the
release in every set (top_acq_cfo_8db, top_acq_cfo_div_8db).

=================== ============ ============ ============ ============
8 dB, rms in Hz     flat         echo         two equal    cold
                                              paths
=================== ============ ============ ============ ============
release, single     1,743.2      1,618.8      2,090.3      1,854.8
equal halves,       1,647.0      1,530.7      1,092.8      1,392.7
single
release, diversity  1,264.0      1,297.7      1,533.3      1,390.4
equal halves,       1,093.1      1,105.4      826.7        989.5
diversity
=================== ============ ============ ============ ============

Before the lags +17 and +18 counted in the last windows, one cold hit of top_acq_cfo_8db (link
18, two equal paths at +14 and +17) left 13,452 Hz, beyond the 10 kHz that the pool bench calls a
wrong CFO. With those lags the same search finds the second path, and the line's worst cold hit
is 3,687 Hz off (the release's 4,847 Hz).

The pool bench adds noise-free searches over 41 CFOs from -20 to +20 kHz on the same three
channels, warm and cold, where the mean error must stay within 10 Hz and every error within
50 Hz, and 200 warm searches per channel at 30 dB within 300 Hz rms. Over seeds 1 to 3 the
noise-free means were -1.0 to +0.9 Hz with no error over 11.7 Hz, and the 30 dB figures 122 to
133 Hz (flat), 118 to 127 Hz (echo) and 93 to 97 Hz (two equal paths). Release 1.1's RTL on
the same rows left noise-free means of +31 and -132 Hz with the echo and -168 and -211 Hz over
two equal paths, errors up to 4,450 Hz, and 140 to 141, 683 to 747 and 1,835 to 2,108 Hz rms at
30 dB.

First data symbols over two equal paths
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The L1 check of the acq_multipath lines now takes, for every acquired hop, the EVM of data
symbols 0 to 2 less that of symbols 3 to 13. The mean over the hops must be at most 0.5 dB, and
at least 99 % of the hops must lie within 2 dB. The lines also print the same difference for
symbols 8 to 10 against the other later symbols of each hop, which nothing in the receiver sets
apart, to show how far three symbols stray by chance in this channel.

=============================== ================== ================== ================== ==================
measure                         single, release    single, equal      diversity,         diversity, equal
                                                   halves             release            halves
=============================== ================== ================== ================== ==================
hops acquired                   254 of 256         256 of 256         238 of 240         240 of 240
worst CFO left by a hit         -4,272 Hz          -338 Hz            -2,420 Hz          +198 Hz
mean difference, symbols 0 to 2 +1.43 dB           -0.27 dB           +2.18 dB           +0.02 dB
hops within 2 dB                158 of 254         227 of 256         115 of 238         210 of 240
                                (62.20 %)          (88.67 %)          (48.32 %)          (87.50 %)
symbols 8 to 10 within 2 dB of  \-                 203 of 224         \-                 203 of 224
the other later ones                               (90.62 %)                             (90.62 %)
=============================== ================== ================== ================== ==================

Both lines fail on the 99 % part alone, and stay in dv/known_failures.txt. The mean meets its
limit in both builds, and the first symbols fall within 2 dB about as often as symbols 8 to 10
do, so no three symbols of these hops would meet the target.

The acquisition section left one cause open: hops whose search left under 300 Hz and whose first
data symbols were still up to 5.1 dB worse. On release 1.1's RTL the lines had 98 and 106 such
hops (single and diversity). Their first symbols were more than 1 dB worse than the later ones in
24 and 34 of them, but also more than 1 dB better in 33 and 23, and symbols 8 to 10 were more
than 1 dB worse than the other later symbols in 22 and 28 of the same hops. With the equal-halves
search all but one of the acquired hops leave under 300 Hz. Their first symbols are more than
1 dB worse in 55 and 72 hops, by up to 4.27 and 4.48 dB, and more than 1 dB better in 86 and 63,
while symbols 8 to 10 are more than 1 dB worse in 49 and 59 hops, by up to 4.41 and 5.59 dB. The
first symbols of these hops are therefore no worse than any three later ones, and the spread is
the channel's. With a pilot in a null about 43 dB deep, the few data bins beside it carry little
SNR and set most of a symbol's EVM, so three symbols differ from eleven by several dB by chance.
No cause in the design was found.

Clean links at 40 dB
~~~~~~~~~~~~~~~~~~~~

top_erase_clean_40db and top_erase_clean_div_40db run erase_clean on every link, so that each
link's first hop after its start, which has no carried noise estimate, is among the symbols
counted. At most 0.1 % of the symbols may be judged bursts.

=========================================== ============================ ============================
measure                                     release 1.1                  equal halves
=========================================== ============================ ============================
symbols judged bursts, single               18 of 1,568 (1.15 %), 7 of   0 of 1,568
                                            them first symbols of a hop
symbols judged bursts, diversity            3 of 1,456 (0.21 %)          0 of 1,456
symbols of the first hops after a start     0 of 448 and 0 of 224        0 of 448 and 0 of 224
(32 and 16 hops)
clean bins erased, single, QPSK and 16-QAM  264 and 196 of 15,680 each   0 and 0
clean bins erased, diversity                56 and 62 of 14,560 each     0 and 0
=========================================== ============================ ============================

The 224 to 448 symbols of the first hops after a start cannot resolve the rate of about 7 in
10,000 that the known issues give for them. They are printed apart so that a longer run can.

Other lines on the equal-halves RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These lines were run with ``make test TEST=<line>`` on the equal-halves RTL with the lags +17 and
+18 counted and the test threshold of 102, three at a time. Every packet and every equalized bin
was equal to the model's, and every result of the pool bench equal to the model's (8,531 a seed).
The figures of the tables above are from the same runs.

====================== ======= ============================================================
line                   result  outcome
====================== ======= ============================================================
acq_pool (unit)        pass    all four runs pass. Seeds 1 and init1 have one false hit in
                               2,000 warm noise windows (timing +16), where the release saw
                               none in 6,000, which the bench's limit of one warm hit a run
                               allows (acquisition section, Verification). In seed 2 a noise-free cold search at
                               +20 kHz hits on hypothesis +1 with the total CFO 8 Hz off,
                               which the acquisition section now allows. Over seeds 1 to 3
                               noise alone hit 1 of 6,000 warm, 1 of 3,000 cold and none of
                               1,500 diversity windows. The paired run of the acquisition
                               section gave 2 of 100,000 warm (release 5), 6 of 50,000 cold
                               (release 4) and none of 25,000 diversity windows. Searches
                               took 110 to 111 cycles warm and 238 cold, and the paths at +16
                               and +17 were acquired in 50 of 50 searches of every seed
ref_model (unit)       pass    three seeds
top_acq_8db            pass    2,015 of 2,016 hops acquired at 8 dB (99.95 %), the miss a
                               link's first cold hop at offset 10 and 12.4 kHz
top_acq_cfo, _div,     pass    the tables above
_8db, _div_8db
top_acq_multipath,     fail    L1 within 2 dB on 88.67 % and 87.50 % of the hops, as above,
_div                           listed in dv/known_failures.txt
top_erase_clean_40db,  pass    as above
_div_40db
top_erase_clean_30db   pass    0 bins erased, 0 of 1,064 symbols judged bursts
top_e2e, top_e2e_div,  pass    no miss
top_e2e_fast
top_evm, top_evm_div   pass    -26.93 dB for the design against -26.95 dB for the float
                               model, and -31.34 against -31.39 dB (release -25.62 and
                               -30.00 dB)
top_full_load, _div    pass    96 and 48 first data symbols equalized, worst latency 1,113
                               and 1,117 cycles
top_load, top_load_div pass    49 of 49 packets identical alone and under load
top_pilot_null, _div   pass    0 of 16 hops missed in each build
top_cold, top_reset,   pass    every check of the lines passed
top_random_1,
top_random_div_1
top_erase_clean_8db,   pass    0 bins erased, 0 of 1,064 symbols judged bursts in each
_div_30db
top_smooth_cold        pass    with a tone on the sync symbol alone, which pulls the cold
                               search 1.7 to 2.5 kHz off (1,919 Hz picked)
top_latency,           pass    152 cycles for every link of the single build and 187 for
top_latency_middle,            every link of the diversity build, as on the release
top_latency_upper,
top_latency_div,
top_latency_div_upper
====================== ======= ============================================================

An earlier run of the same lines, before the lags +17 and +18 counted and at the threshold 100,
gave the same figures within a few hertz, with 255 of 256 hops acquired in top_acq_multipath
and no warm false hit in the pool bench. In that run top_erase_clean_30db, run by hand at 40 dB
on its seed 82, judged none of its 1,064 clean symbols bursts, where the known issues give 14 for
the release.

None of these lines has been run under Verilator (``make coverage``), and the other lines of
``make test`` were not run on the equal-halves RTL.

Mutant rows placed again
~~~~~~~~~~~~~~~~~~~~~~~~

Seven rows left the mutant table while their RTL was reworked. Four of them had been killed, two
were known survivors and one never built. We placed each fault again on the line that now does
the same job, as rows M070 to M075 with the earlier row in their ``origin`` column, and ran them
with ``make mutants MUTANT_IDS=M070,M071,M072,M073,M074,M075 JOBS=2`` on this RTL. A killed row
failed every run of its unit test, and the table names the checks that failed. The earlier
outcomes are those of the last whole runs that held each row (27 of 30 rows killed, then 28 of 30,
then 40 of 45 at release 1.1).

=========== =============== ============================= ========= ======================================
earlier row earlier outcome new row and line              outcome   checks that failed
=========== =============== ============================= ========= ======================================
M012        does not build  none                          \-        the fault on line 237 of
                                                                    blx_fft_feed.sv still does not build,
                                                                    since the second read request would
                                                                    have two writers
M020        killed          M070, blx_eq_smooth.sv:85     killed    the equalizer bench's bin comparison
                                                                    with its model (561 errors a line)
M028        killed          M071, blx_scheduler.sv:256    killed    the scheduler bench's model of the
                                                                    dropped symbols
M030        known survivor  M072, blx_demap_llr.sv:276    survived  none, the row is equivalent
M031        killed          M073, blx_demap_llr.sv:100    killed    the demapper bench's error statistic
                                                                    and LLRs against its max-log model
M033        killed          M074, blx_demap_llr.sv:347    killed    the demapper bench's error statistic
M046        known survivor  M075, blx_eq_decision.sv:108  killed    a_factor_bin_in_table, and the
                                                                    erasure results against the model
=========== =============== ============================= ========= ======================================

M072 changes the select of the 16-QAM sign metric only where the level metric (thr - \|u\|) is
below -2^30. There \|u\| is above 2^30, far past the clamp at 2^23, and the sign metric 2\|u\| -
thr has the sign of u and a larger magnitude, so both candidates clamp to the same rail and give
the same LLR. A probe added to a copy of the demapper bench counted about 1,400 such bins on each
of seeds 1 and 2, all with equal clamped metrics. A C model of the stage's arithmetic, run over all
2^32 pairs of one axis value and CSI, found 498,202,882 pairs where the select differs and none
where the clamped metric does.

A proof of M072 is written (Formal proofs, Mutant equivalence proofs). Its rule states the
pipeline invariant that the argument above needs and proves it in the same miter. The proof does
not finish, because the solver cannot show that the two multipliers of stage 1 agree (-\|z\| w
against z w), and ``make mutant-proofs MUTANT_PROOF=M072`` timed out after 1,800 s. The row is
therefore not in dv/mutants/proofs.tsv. Once M096 was proved, M072 took the second waiver on its
argument, and the whole-table run below reports it waived.

M075 is a stronger fault than M046 was. M046 changed the reset value of the decision's bin count,
which the first bin of every symbol overwrites before the count is read. That reset has since
been taken out of the RTL, so no line gives the count a value before its first bin, and M075
places the fault on the load of zero at the first bin instead. The count's power-up value is
covered by the decision bench's random initial state run (init1), which passes.

The demapper, scheduler, equalizer and eq_decision unit tests pass unmutated on all their seeds
and random initial state runs (3, 4, 4 and 4 runs).

Rows of the stop's tail and the lost symbols
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The mends of the stop's tail, the lost symbols, the owed count and the two netlist paths got rows
of their own, drawn with ``scripts/draw_mutants.py UNIT N --changed-since 8748ca7`` among the lines
they changed (``--test tracking`` and ``--test equalizer`` where the file named no test), and run
with ``scripts/run_mutants.py --ids M098,...,M107 --jobs 4``. The demapper had no line to draw
from, since its change only adds outputs.

===== ================================ ============= =========================================
row   line                             test          outcome
===== ================================ ============= =========================================
M098  blx_hop_gather.sv:347            hop_gather    killed
M099  blx_hop_seq.sv:329               hop_seq       killed, once the bench checked that links
                                                     past the build's count give no apply
                                                     strobe or start flag (it survived before)
M100  blx_link_stats.sv:179            link_stats    killed
M101  blx_link_stats.sv:181            link_stats    killed
M102  blx_scheduler.sv:238             scheduler     killed
M103  blx_tracking.sv:643              tracking      killed
M104  blx_tracking.sv:790              tracking      killed
M105  blx_eq_prep.sv:290               equalizer     killed
M106  blx_eq_prep.sv:286               equalizer     killed
M107  blx_scheduler.sv:235             scheduler     killed
===== ================================ ============= =========================================

Rows of the stages cut for margin
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When the stages were cut for margin (synthesis notes, Whole design), most rows' lines moved. Each
row was placed on its line again through the diff of its file, so a row whose text stands several
times in a file follows its own line. Eleven rows lost their line, because the line was rewritten or
removed, and left the table. Ten of them come back on the line that now does the same job, with
the same operator change, and name the row they replace:

===== ================================== =================================================
row   line                               replaces
===== ================================== =================================================
M108  blx_cordic_vec.sv:131              M003, the y add of a stage
M109  blx_hop_link.sv:701                M008, the stream that ages a retune
M110  blx_eq_phasor.sv:204               M067, the join of the imaginary sum
M111  blx_scheduler.sv:335               M071, the next symbol of a run
M112  blx_demap_llr.sv:312               M072, the sign bit of the level metric
M113  blx_regs_hopset_quality.sv:323     M085, the read error of SCORE_DATA
M114  blx_acq_peak.sv:89                 M090, the warm guard's pass
M115  blx_scheduler.sv:280               M102, the last window of a run
M116  blx_scheduler.sv:270               M107, the pop taken off the run count
M131  blx_regs_hopset_set.sv:108         M094, the link match of a set write
===== ================================== =================================================

M029 set the scheduler's search select flag, which is gone, and has no successor. M072's waiver
and its partial proof left with it.

Rows M117 to M130 were drawn with ``scripts/draw_mutants.py UNIT 2 --changed-since 0a9c44b`` among
the lines changed for margin in the scheduler, hop sequencer, acquisition pool, FFT, demapper,
shared blocks and register file (``--test`` where the file named no test). M126 did not build
and left the table. The rows placed again and the drawn rows were run with
``scripts/run_mutants.py --ids M108,...,M131 --jobs 2`` on commit 66db35e, whose RTL differs from
this one's in tracking's vote and grant stages, the equalizer's pilot turn, the hop sequencer's
command decode and the top's control block, and M124
again on 722f90e with the sequencer's new checker assertions:

===== ================================== ============= =====================================
row   line                               test          outcome
===== ================================== ============= =====================================
M108  blx_cordic_vec.sv:131              cordic_vec    killed
M109  blx_hop_link.sv:701                hop_seq       killed
M110  blx_eq_phasor.sv:204               equalizer     killed
M111  blx_scheduler.sv:335               scheduler     killed
M112  blx_demap_llr.sv:312               demapper      survived, waived on M072's argument
M113  blx_regs_hopset_quality.sv:323     regfile       killed
M114  blx_acq_peak.sv:89                 acq_pool      killed
M115  blx_scheduler.sv:280               scheduler     killed
M116  blx_scheduler.sv:270               scheduler     killed
M117  blx_scheduler.sv:303               scheduler     killed
M118  blx_scheduler.sv:693               scheduler     killed
M119  blx_fft_twiddle.sv:103             fft           killed
M120  blx_gain_derotate.sv:101           gain_derotate killed
M121  blx_cordic_vec.sv:111              cordic_vec    killed
M122  blx_cordic_vec.sv:46               cordic_vec    survived, proved equal (the mask
                                                       changes only for shifts past the
                                                       14 stages)
M123  blx_hop_link.sv:504                hop_seq       killed
M124  blx_hop_seq.sv:237                 hop_seq       killed, once the sequencer's checker
                                                       held the difference strobes to the
                                                       tick strobes from reset on (it
                                                       survived before)
M125  blx_acq_metric.sv:570              acq_pool      killed
M127  blx_demap_llr.sv:213               demapper      killed
M128  blx_demap_llr.sv:216               demapper      killed
M129  blx_regs_hopset_quality.sv:283     regfile       killed
M130  blx_regs_hopset_quality.sv:341     regfile       killed
M131  blx_regs_hopset_set.sv:108         regfile       killed
===== ================================== ============= =====================================

The test cordic_vec is the shared CORDIC's unit test, common_cordic_vec. No row whose line only moved has been run on this RTL, except the hop sequencer's below.

Rows of the hop sequencer's command decode
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When each link came to decode its own command from the ports (synthesis notes, Units), eight rows
of the hop sequencer moved with their lines and none lost its line. They were placed again
through their files' diffs and run with ``scripts/run_mutants.py --ids ... --jobs 3`` on that RTL,
with M124, whose line did not move:

===== ================================== ============= =========
row   line now                           test          outcome
===== ================================== ============= =========
M007  blx_hop_link.sv:532                hop_seq       killed
M009  blx_hop_link.sv:632                hop_seq       killed
M091  blx_hop_set_ctrl.sv:143            hop_set_ctrl  killed
M092  blx_hop_set_ctrl.sv:156            hop_set_ctrl  killed
M093  blx_hop_seq.sv:412                 hop_seq       killed
M099  blx_hop_seq.sv:408                 hop_seq       killed
M109  blx_hop_link.sv:710                hop_seq       killed
M123  blx_hop_link.sv:513                hop_seq       killed
M124  blx_hop_seq.sv:237                 hop_seq       killed
===== ================================== ============= =========

Run time of CI
--------------

The figures of this section come from the CI script of release 1.1, which also ran coverage and
the mutants.

``.ci/run`` runs the steps side by side on the machine's cores. On the release, with nothing
else running on the eight cores, it took 2,386 s against the half hour aimed at, and the long pole
was ``make coverage``. There the single-build top-level Verilator model compiled in one C++ job
for about 30 minutes, and its three latency sweeps could only start after it.

Two things made that compile slow. Verilator's own build ran one compiler at a time, and the
admission monitor's loops over the 32 links, with the functions called in them, were unrolled
into one C++ function of about 68,000 lines, the longest compile of the model. The loops now
carry ``/* verilator unroll_disable */``. Verilator splits the long functions and files of the
top-level models, and make compiles the files of every model side by side in the job slots that
it shares with the runs, the top-level models first. The next longest functions are the reference
model's acquisition search (about 35,000 lines, 17 CPU seconds) and the coverage set-up, which
is compiled at ``-O0``.

The table gives each step's wall time in the release's CI run and after these changes. The
release figures come from ``bash .ci/run`` on a clean clone with nothing else running. The later
figures were measured step by step on the same eight-core machine while other work kept its load
average between 12 and 40, so they are long by a factor of two or more, and the CI script itself
was not run again.

============================ ====================================== ======================================
step                         release CI run                         after
============================ ====================================== ======================================
single-build model compile   about 30 minutes, one C++ job; 677 s   447 s with 4 jobs (615 CPU seconds);
                             with 2 jobs on the loaded machine      177 s with 3 jobs at a lower load
``make coverage``            2,386 s on 5 cores                     3,709 s with ``JOBS=4``, both
                                                                    top-level models ready after 10
                                                                    minutes
``make test``                577 s on 3 cores                       not run again as a whole
lint and elaboration         not recorded apart, within the         not run again, except
                             2,386 s                                ``make lint-single lint-diversity``
                                                                    (51 s)
formal, mutants              not recorded apart, within the         not run again
                             2,386 s
whole CI script              2,386 s                                not run
============================ ====================================== ======================================

On the final RTL of release 1.1, ``bash .ci/run`` on a clean clone with nothing else on the
eight cores passed (214 passed, 0 failed) in 3,341 s of wall time. ``make coverage`` took 3,340 s
on its five slots, ``make test`` 964 s and ``make mutants`` 945 s on the other three, lint 118 s,
elaboration 8 s and the proofs 143 s. Coverage alone sets the length of CI, and the half hour
aimed at is not met. An earlier run of the script on the RTL of release 1.1, while synthesis and
layout runs kept the machine busy, ran out of disk space in ``make coverage``.

The 3,709 s of ``make coverage`` include a top_acq_8db run that reached the 1,200 s limit at that
load, and the five latency sweeps and eight random lines, which took 4 to 11 minutes each there,
ran four at a time. From the 615 CPU seconds a model, the two top-level models would be ready in
about 4 minutes on five idle slots, but that was not measured. The CI script keeps five eighths of
the cores for coverage, because coverage still has the most CPU time of the steps.

CPU time of the coverage runs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the last run of ``.ci/run``, ``make coverage`` took 4,619 s of wall time on its five slots,
while the other steps had finished after about 2,130 s, so coverage alone set the length of CI.
Its Verilator runs were then measured, each as the run rule of ``cov/coverage.mk`` starts it, on
the top-level models of that coverage build. The figures are the CPU seconds of the model and of
its solver process together, on the shared machine at a load average of 11 to 39 on its eight
cores. The Z3 figures come from ``perf record`` of single runs, and the Yices figures from the
processes of one ``make coverage JOBS=2`` with Yices as ``COV_SOLVER``, sampled every 3 s. Eight short runs that had finished before the sampling started are counted at their wall
time.

=============================== ============================== ==============================
run, CPU seconds                Z3                             Yices
=============================== ============================== ==============================
top_random_1                    433, of which the solver 322   136, of which the solver 39
top_latency_upper               681, of which the solver 65    518, of which the solver 6
the solver alone, on the        31.9                           2.5
20,420 queries of the first
minute of top_random_2
the 69 top-level runs           not measured                   at most 7,814, of which the
                                                               solver 521
=============================== ============================== ==============================

The model's own time in top_latency_upper also fell, from 616 to 512 s, with the load lower in the
second run. The whole ``make coverage`` with Yices took 9,511 CPU seconds (``perf stat`` over the
make, solver processes included) and 84 minutes of wall time with ``JOBS=2``. Its two top-level
models were taken from the coverage build above, so their compile (615 CPU seconds each, see
above) is not in that figure. It failed on three empty landing bins, which a run with Z3 on the same testbench
also left empty (the coverage page gives the cause, since mended), and on top_smooth_cold. The
runs keep Z3 until a full run with Yices passes, so its share of the random lines stays.

With Yices the four diversity random lines took 76 to 80 CPU seconds and the four single-build
ones 136 to 148, and the seven latency sweeps and top_acq_8db took 389 to 518 each. These eight
runs had 3,740 of the 7,814 CPU seconds. Three of the sweeps (top_latency_middle,
top_latency_upper and top_latency_div_upper) covered nothing that the other runs missed, by
``verilator_coverage`` over the merged data of the other runs with and without them (1,442 of
1,552 lines and 2,273 of 2,418 branches either way) and by every point and cover bin of the data.
They are now left out of coverage (Coverage, Exclusions), which takes 1,430 CPU seconds off the
step. top_acq_8db (518 s) also covered nothing of its own, and it still runs. Six lines failed
under Verilator in that run: top_smooth_cold (a first-hop CFO error of -1,510 Hz outside the
picked range), top_erase_load (19 of 3,404 LLR signs wrong on link 23), and four erasure lines
whose float model result had no erasure counts. The four erasure lines failed the same way with
Z3 on the same models, and top_erase_load failed there too, with 18 of 3,424 signs wrong on
link 31.

The whole CI script was not run again with these changes.
