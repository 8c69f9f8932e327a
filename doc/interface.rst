Interface specification
=======================

The receiver is one block, blx_ofdm_rx, on one clock and one reset. Samples of 32 streams come
in interleaved on one AXI4-Stream, LLR packets for every link leave on another, retune requests
for the RF front end leave on a third, and software controls the block through an AXI4-Lite
slave with one level interrupt. Both builds have the same ports. The parameter NUM_ANTENNAS
selects the single build (1, 32 links of one antenna) or the diversity build (2, 16 links of two
antennas). Link k reads stream k in the single build, and streams 2k (antenna A) and 2k + 1
(antenna B) in the diversity build.

This page says what is seen at the ports, fully enough to verify the block from it together with
the datapath sections of the specification. Signal formats inside the block are given there.

Ports
-----

Every port except rst_n is synchronous to the rising edge of clk. The reset column gives the
value while rst_n is low and during the context clear that follows it (see Reset). Data outputs
marked with a dash carry no meaning while their valid is low.

======================== ===== ===== ===== ==================================================
port                     dir   width reset meaning
======================== ===== ===== ===== ==================================================
clk                      in    1     \-    384 MHz clock, 250 cycles per nominal stream sample
rst_n                    in    1     \-    asynchronous active-low reset
s_axis_sample_tvalid     in    1     \-    sample beat valid
s_axis_sample_tready     out   1     0     sample beat accepted
s_axis_sample_tdata      in    32    \-    I in bits 11:0, Q in bits 27:16, others ignored
s_axis_sample_tdest      in    5     \-    stream number 0 to 31
m_axis_llr_tvalid        out   1     0     LLR beat valid
m_axis_llr_tready        in    1     \-    LLR beat accepted
m_axis_llr_tdata         out   64    \-    ten 6-bit LLRs in bits 59:0, bits 63:60 zero
m_axis_llr_tlast         out   1     \-    last beat of a symbol's packet
m_axis_llr_tuser         out   32    \-    packet fields, below
m_axis_retune_tvalid     out   1     0     retune request valid
m_axis_retune_tready     in    1     \-    retune request accepted
m_axis_retune_tdata      out   32    \-    retune payload, below
s_axil_awvalid           in    1     \-    write address valid
s_axil_awready           out   1     0     write address accepted
s_axil_awaddr            in    12    \-    write byte address, bits 1:0 ignored
s_axil_awprot            in    3     \-    ignored
s_axil_wvalid            in    1     \-    write data valid
s_axil_wready            out   1     0     write data accepted
s_axil_wdata             in    32    \-    write data
s_axil_wstrb             in    4     \-    byte strobes
s_axil_bvalid            out   1     0     write response valid
s_axil_bready            in    1     \-    write response accepted
s_axil_bresp             out   2     \-    OKAY (00) or SLVERR (10)
s_axil_arvalid           in    1     \-    read address valid
s_axil_arready           out   1     0     read address accepted
s_axil_araddr            in    12    \-    read byte address, bits 1:0 ignored
s_axil_arprot            in    3     \-    ignored
s_axil_rvalid            out   1     0     read data valid
s_axil_rready            in    1     \-    read data accepted
s_axil_rdata             out   32    \-    read data
s_axil_rresp             out   2     \-    OKAY (00) or SLVERR (10)
irq                      out   1     0     level interrupt, active high
======================== ===== ===== ===== ==================================================

The timing constraints leave 40 percent of the 2,604 ps period (1,042 ps) outside the block on
every input and output, with 20 ps of hold, so the neighbours are expected to register every
port. rst_n is asynchronous and has no timing of its own.

Sample input
------------

Every beat carries one sample of the stream named by TDEST, as 12-bit two's complement I and Q.
TREADY is high in every cycle outside reset and the context clear that follows it, so the
input never stalls and one stream can never hold up another. Beats of one stream may come back to
back in consecutive cycles.

Each stream counts its accepted samples in a 32-bit counter that starts at 0 after reset and
wraps. The count of a sample is the counter value before it is accepted, so the first sample
after reset has count 0, and SAMPLE_COUNT[s] shows the counter. This count is the only clock a
link follows. Every later event (window positions, the apply point, commands) is keyed to it,
never to the cycle in which a sample arrives, so the timing of beats on the port changes when
results appear but never what they are.

Samples of a stream whose link is not running are counted and written like any others, and they
are never read.

LLR output
----------

Every data symbol of a running link yields exactly one packet, in symbol order within the link.
A processed symbol is 4 beats in QPSK and 8 beats in 16-QAM. A dropped symbol is one beat of
zero LLRs. TLAST is set on the last beat of every packet, and TUSER is the same on every beat of
a packet:

========= ========== =====================================================
bits      field      meaning
========= ========== =====================================================
4:0       link       link number
8:5       symbol     data symbol index within the hop, 0 to 13
24:9      hop        hop counter of the symbol's hop
25        mod16      1 for 16-QAM, 0 for QPSK (0 in a dropped packet)
26        acq_miss   the hop's search missed, the symbol used flywheel timing (0 in a dropped packet)
27        dropped    the window could not be read intact, all LLRs are zero
31:28     reserved   zero
========= ========== =====================================================

Beat b of a packet holds LLRs 10b to 10b+9, LLR 10b+i in bits 6i+5 to 6i. LLR n is the LLR of
bit n of the symbol as the numerology section numbers the bits (bit 2j and 2j+1 on data bin j in
QPSK, bits 4j to 4j+3 in 16-QAM). The 20 unused LLR positions of the last QPSK beat do not exist,
since 40 LLRs fill four beats exactly. An LLR is a 6-bit two's complement value from -31 to +31,
and it is positive when the bit is more likely 0.

With erasure on (ERASE_CFG), every LLR of an erased data bin is zero, and every LLR of a burst
symbol is zero. Such a packet keeps its length and its TUSER, so an erased bin looks like a bin
that carries no information. How bins and bursts are judged is given in the equalizer section.

With channel tracking on (CFG track_en), each symbol is equalized with a blend of its pilot
estimate and a per-bin channel tracked from the decisions of the earlier symbols of its hop
(channel tracking section). The packets are unchanged in form, and a lone link's latency grows
by two cycles.

Packets of one link leave in symbol order. Packets of different links leave in the order they
are admitted to the datapath, which depends on load, so the order between links is free and a
testbench must compare per link.

TVALID, once high, stays high with TDATA, TLAST and TUSER stable until TREADY. Backpressure on
TREADY never stalls the datapath. It only holds up admission of new symbols, and a long stall
ends in dropped symbols, each still delivered as its one-beat packet.

Dropped symbols
~~~~~~~~~~~~~~~

A symbol is dropped only when its samples may already have been overwritten in the sample buffer
by the time its turn comes. Data symbol d of a hop with offset o needs its samples from slot
position 76 + 40d + o on (the FFT window with its cyclic prefix and the fine-timing shift). The
symbol is dropped if, two cycles before its admission, a stream of its link had accepted 112 or
more samples from that one on (the buffer's 128 samples less a 16-sample margin for the read and
one sample for the age of the count), and it is processed otherwise. The offset o is the one the hop's search found, and 0 after a miss. A
dropped packet does not show acq_miss, so a testbench that judges a drop takes the hop's outcome
from its other packets or from a model. The admission itself is not seen at the ports, but it
comes before the packet leaves, so a drop is wrong when the symbol was still readable in the
cycle its dropped packet left.

The symbol closes 44 samples past that point, so a symbol admitted on time is far from the limit.
The 68 samples left take at least 3,840 cycles within the input limits, against an FFT wait bound
of 1,096 cycles.

Beyond the input limits a symbol that was admitted can still be dropped, when the ingest reaches
its window while it is read (see Limits).

Retune requests
---------------

=========== ========== =====================================
bits        field      meaning
=========== ========== =====================================
4:0         link       link to retune
10:5        freq       frequency index 0 to 39 (2402 + 2i MHz)
26:11       hop        hop counter of the new hop
31:27       reserved   zero
=========== ========== =====================================

A request for hop h+1 becomes pending at the link's apply point (numerology section, hop
boundary and apply point), which is the hop boundary or, after a positive offset, the close of
the hop's last data symbol. In the diversity build the apply point is reached when the later
antenna's sample is accepted. A start command makes the first hop's request pending at once, with
the START_HOP counter and the frequency that the hop generator, stepped once from SEED, draws from
the start set. When the start set holds fewer than 40 frequencies the request waits for the set
select and becomes pending within 38 cycles of the start. With no other request pending or on the
stream, a start's request is on the stream within 16 cycles of the start's write cycle, or 54 when
the start set holds fewer than 40 frequencies. Every frequency is drawn from the set
in force for its hop (hop-set section of the specification), which is all 40 after reset, and
then the frequency is that of the release. The front
end is expected to retune when it accepts the request.

Each link has at most one pending request. Pending requests are sent in rotating link order, one
at a time. TVALID stays high with TDATA stable until TREADY. A request appears on the stream 6
cycles after its apply sample is accepted at the earliest, and within 16 cycles when no other
request is pending or on the stream.

The wait of a request is counted in samples of the link's antenna A stream. A request that is
accepted only after 40 or more such samples have been accepted past its apply sample is late: it
counts once in the link's late retune counter and sets the retune_late cause, and it is still
sent. If the link's next request becomes pending while the old one is still waiting and not yet
on the stream, the old one is dropped, counted as late unless it already was, and the new one
takes its place. A request already on the stream is always completed, and the new one follows it.

Control and interrupt
---------------------

.. include:: registers.rst

Commands and settings at the ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A link runs between a start and a stop, and in the diversity build until a skew error. The
boundaries of a start are the counts of the first slot's position 0 on each stream, and each
must lie ahead of its stream's count in the write cycle of the start. For example, the testbench
takes the stream's count and writes that count plus 24 samples, which leaves ample time for the
five register writes of a start at the fastest input rate.

Where a write and a link's sample timing meet, the cycle in which the sample was accepted
decides. With w the write cycle of a register write:

====================== ====================================================================
write                  reaches
====================== ====================================================================
CFG, GAIN, ERASE_CFG,  the first apply point whose apply sample is accepted in cycle w - 4 or
HOPSET_CFG,            later, and an apply point whose sample came earlier copies the old value
HOPSET_LEVEL,
HOPSET_RETURN
cold restart           the first apply point whose apply sample is accepted in cycle w - 3 or
                       later
stop                   every sample accepted in cycle w - 1 or later: windows closed by samples
                       up to cycle w - 2 are processed and output, and later ones never close
NEXT_SET_ARM           judged against the hop counter after every apply point whose apply
                       sample is accepted in cycle w - 3 or earlier
====================== ====================================================================

After a stop no new window closes and no apply point or retune follows. Every window that closed
before it is still processed and output, and the link becomes idle when the last of them has
left the datapath. A retune request that was already pending may still be sent. A cold restart
makes the next hop's search a cold one, and symbols of earlier hops keep the state they were
admitted with.

The two rules hold together when a stop follows a cold restart closely. An apply point whose
sample is accepted before the stop reaches it still takes a cold restart that reaches it, and the
stop cancels only a cold restart that no such apply point has taken. For example, a link at epoch
1 gets a cold restart written in cycle T - 5 and a stop written in cycle T + 2, and its apply
sample is accepted in cycle T. The new hop is cold with epoch 2, and once the link is idle STATUS
shows that hop with epoch 3, cold set and locked clear.

A stop, a start and a cold restart keep the link's carried CFO, noise estimates and stored
pilots, which only a reset clears. A start's first job is a first-of-hop job.

In the diversity build a link whose two stream positions differ by more than 8 samples raises a
skew error. The check runs from the first accepted sample that brings either stream of the link to
position 0 or beyond after a start. A stream with no sample accepted since the start counts as
position -1. On a skew error the link's running bit clears, the skew_error status bit and interrupt
cause are set, and from then on the link closes no window and reaches no apply point, as after a
stop. Only a start re-bases both streams and clears the status bit.

Changing the hop set and restarting
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Software and the body pack change sets together at an agreed hop. Software reads the proposal,
sends it with an instant a few hundred hops ahead to the body pack, writes NEXT_SET_LO and then
NEXT_SET_ARM with the same set and instant, and reads ACTIVE_SET_HI to see the armed bit set and
the refusal code 0. It keeps the agreed set and instant until the instant has passed.

A stop, a skew error and a cold restart leave the active set and the armed change as they are.
To restart a link, software proceeds as follows:

1. It writes BOUNDARY_A, BOUNDARY_B, START_HOP and SEED as for any start.
2. It writes START_SET_LO and START_SET_HI with the set in force at START_HOP: the agreed new set
   when START_HOP is at or past the instant, and the old set otherwise.
3. It writes the start to COMMAND.
4. When START_HOP lies before the instant, the start keeps the armed change (instant 1 to 2^15 - 1
   hops past START_HOP), and the link changes sets at the instant. It is cancelled otherwise, and
   ACTIVE_SET_HI shows the armed bit clear. Software may arm the agreed change again, which is
   then refused if the instant is less than two hops ahead.

For example, after a skew error at hop 990 with an instant of 1,000, a start at START_HOP 995
with the old set in START_SET comes back on the old set and changes at hop 1,000. A start at
START_HOP 1,020 needs the new set in START_SET.

Ordering where requests meet
----------------------------

The register map above lists the cases where register accesses meet each other, a counter, an
interrupt cause or an apply point. The cases seen at the streams are:

=============================================================== ===========================================
case                                                            outcome
=============================================================== ===========================================
two symbols of one link                                         leave in symbol order, never reordered
symbols of two links closing or finishing together              order free, each within the wait bound
a dropped symbol and a processed one of one link                symbol order, like any two symbols
cold restart or settings write near an apply point              by acceptance cycle, as in the table above
several cold restarts before one apply point                    one cold hop, the epoch advances once
SAMPLE_COUNT read cycle is the cycle a stream sample is taken   the count without that sample
two retune requests pending on different links                  sent in rotating link order
new request of a link while its old one waits                   old one dropped and counted late, unless already on the stream
=============================================================== ===========================================

Reset
-----

rst_n is asserted asynchronously and released through a two-flop synchronizer. Reset clears all
control state of the block: every link is stopped and idle, sample counts are 0, the output FIFO
is empty, and every register holds its reset value. After release the block runs a context
clear of 32 cycles over the per-link state. Until that clear is done no port accepts a transfer:
s_axis_sample_tready, s_axil_awready, s_axil_wready and s_axil_arready are low, and
m_axis_llr_tvalid and m_axis_retune_tvalid are low. The first cycle in which each of them may
accept is the cycle after the clear ends. Counting rising clock edges from the first one at which
rst_n is high, the synchronizer releases the block at the second edge, the clear runs from the
third to the 34th, and the ready signals rise at the 35th, so the first transfer completes at the
36th edge. An access in that first cycle is served normally.

The quality table of hop-set blacklisting is cleared in the 1,280 cycles after the release, one
entry per cycle. A SCORE_DATA read in that time returns the reset entry, and a hop end waits for
the clear to finish, so nothing is lost.

The reset of every unit is the synchronizer's second flop alone, and the handshake outputs and
the interrupt are gated with it. Both flops of the synchronizer are cleared by the level of
rst_n, so s_axis_sample_tready, m_axis_llr_tvalid, m_axis_retune_tvalid, s_axil_awready,
s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid and irq go low as soon as rst_n falls
(one clear-to-output delay of the flop and the gate), before any clock edge and whatever state
the flops power up in. They stay low until the synchronizer releases the block.

A reset pulse on rst_n must be long enough to clear the synchronizer's flops, which is the
minimum pulse width of their clear pin. A shorter pulse either clears them, and the block then
goes through a whole reset released at the second edge, or it leaves them set and changes
nothing. The raw rst_n reaches no other flop, so a short pulse never resets part of the block.

A simulator clears a flop on the falling edge of its clear rather than by the level. A
simulation of the block must therefore start with rst_n high and drive it low before the first
clock edge, for example high at time zero and low one step later. With rst_n low from time
zero, flops that start at 1 (a two-state random start) see no edge, and the block and its
outputs are held in reset only from the first rising clock edge.

There is one clock domain and one reset. No part of the block can be reset alone.

Limits
------

============================================================== ====================================
limit                                                          value
============================================================== ====================================
fastest average input per stream for which the guarantees hold 1 sample per 64 cycles
burst above that average, per stream                           8 samples
skew between the two streams of a diversity link               8 samples, beyond it a skew error
latency of a lone link                                         200 cycles
latency with every link finishing together                     1,500 cycles
FFT job wait, one window due per link                          1,064 cycles (single), 1,096 (diversity)
search wait                                                    2,404 cycles (single), 1,204 (diversity)
readability of a data symbol's samples                         112 samples from position 76 + 40d + o
readability of a sync window after it closes                   48 samples
retune request on the stream after its apply sample            6 to 16 cycles, no other request pending
retune request late after                                      40 samples of antenna A
============================================================== ====================================

Latency runs from the cycle in which the symbol's last sample is accepted (the later antenna's in
the diversity build) to the cycle in which the last beat of its packet is accepted, with LLR
TREADY held high. The first data symbol after a start is left out of the bound with every link
finishing together, because it also waits for the cold searches of every link.

The waits are counted from the cycle a request becomes a candidate to its admission, leaving out
cycles in which the oldest data job lacks output credits. The scheduler section gives the bound
when several windows of one link are due at once.

Within these limits the three invariants hold: a link's LLRs, and its rows of the quality table
with its proposal and change count, are bit-identical whatever its neighbours do, no symbol of a
link is lost, duplicated or reordered, and no link waits longer than the scheduler's bound.

Beyond the input limit the block still accepts every beat, and it never reads a word of the
sample buffer in the cycle in which the ingest writes it. A data window that is overwritten before
its symbol is admitted becomes a dropped symbol. A data symbol whose window the ingest reaches
while the FFT feed reads it leaves as a dropped symbol in the same way: one beat with the dropped
bit set, in its place in the link's symbol order, and it is counted in EVENT_COUNT and sets the
dropped cause like any dropped symbol. Such a symbol adds nothing to the hop-set
badness inputs, its vote and common phase do not reach tracking's loop, and when it was its hop's
first job, its search result stays for the link's next job, which then starts the hop. A sync
window that the ingest reaches before its search has read all of it gives a miss.
