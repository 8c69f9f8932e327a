Ingest, sample buffer and timebase
==================================

The ingest takes every beat of the sample stream, counts it against its stream and writes it into
that stream's tile of the sample buffer. For each written sample it hands one tick to the hop
sequencer, which follows every link's position in its hop slot and tells the scheduler when a
sync window or a data symbol has closed. The hop sequencer also owns the hop generator, the drift
filter, the records of the current and previous hop that the scheduler reads, and the retune
stream. Slot positions, the apply point, the drift filter and the hop generator are defined in the
numerology section. This section adds what the three units do cycle by cycle.

In this section a tick "in cycle t" means that ``ingest_hop_tick_valid`` is high in cycle t.

Ingest
------

``s_axis_sample_tready`` is high in every cycle except while ``rst_n`` is low and while
``init_busy`` is high, so every offered beat is accepted outside those times. I is taken from
TDATA[11:0] and Q from TDATA[27:16], and the other bits are ignored. TDEST is the stream.

A beat accepted in cycle a is counted in cycle a + 1 and written in cycle a + 2. The write goes to
the tile of its stream at address (count mod 128), where count is the number of samples of that
stream accepted before it, and the tile word is {Q, I}. The tick, carrying the stream and the same
count, is raised in the cycle of the write. A tile read requested after the tick has been seen
therefore always finds the sample.

Beats of one stream may arrive in consecutive cycles. Each counter updates in the cycle after its
beat is accepted, so the next beat of the same stream already reads the new value and nothing
stalls.

``ingest_count[s]`` is the number of samples of stream s accepted so far. It counts acceptances
and leads the tile writes by one cycle. A reader that judges intactness from it will sometimes
consider a window overwritten one cycle early, never late, so the check stays safe.

No digital gain is applied here. Tiles hold raw samples, and the readers apply the gain of the hop
they work for.

Sample buffer
-------------

Each of the 32 streams has a tile of 128 words of 24 bits in a one-read one-write RAM. The
ingest owns every write port. Read clients 0 and 1 are the two lanes of the FFT feed, and clients
2 and up belong to the acquisition engines, two per engine (antenna A, then antenna B). A client
presents a valid, a stream and an address, and the word comes back on its data output exactly two
cycles later: one cycle for the RAM and one for the register after the client's tile select. A
read of the address that is being written in the same cycle returns the old word.

A tile's read port has one owner at a time. The scheduler grants that ownership, and an assertion
in the buffer's checker fires if two clients address the same tile in one cycle.

Hop sequencer
-------------

Link state
~~~~~~~~~~

=============================== =========================================================
state                           meaning
=============================== =========================================================
running                         set by start, cleared by stop and by a skew error
position per stream             slot position of the stream's last accepted sample
slot base per stream            count of position 0 of the current slot
slot length                     639, 640 or 641
drift filter                    signed, in 1/16 sample
hop counter, generator state    as in the numerology section
epoch                           4 bits, advanced by commands
acquisition mode                cold or warm, taken by the next hop unless a cold restart is
                                pending
cold restart pending            set by a cold restart, taken at the next apply point
consecutive misses              4 bits, misses of warm hops since the last hit
current and previous hop record ``hop_info_cur`` and ``hop_info_prev``
window event queue              one sync entry and one data entry (first symbol, count)
retune request                  pending flag, wait counter, late flag
active set and armed change     40-bit set, and a set with its instant (hop-set section)
next frequencies                the next hop's frequency on the active and on the armed set
=============================== =========================================================

A stream's position is the count difference to its slot base until the stream first reaches
position 0 after a start, and from then on it advances by one per tick. At every apply point both
streams of the link move back by the length of the slot just ended. A link's position is that of
its stream with the lower position, so in the diversity build a position is reached when the later
antenna reaches it.

Hop records
~~~~~~~~~~~

``hop_info_cur[k]`` describes the hop that link k is in, and ``hop_info_prev[k]`` the one before.
Start fills the current record and clears the previous one (valid low). At each apply point the
current record becomes the previous one and a new current record is written. The new record holds
the new hop counter, frequency, epoch, acquisition mode and cold round, with outcome, miss flag and
offset zero and both slot bases advanced by the slot length. In the single build ``slot_base_b``
is always 0.

The configuration field of the new record is copied from ``regs_cfg_shadow[k]`` in the cycle in
which ``hop_regs_apply[k]`` is high. That is one cycle after the other fields were written, and it
is the same cycle in which the register file copies its shadow set to the active set, so the two
always agree. A shadow write completing in that cycle is not part of the copy.

When the search outcome of the current hop arrives, the record's ``outcome_known`` is set, with
``acq_miss`` and ``offset`` filled in.

Tick to event timing
~~~~~~~~~~~~~~~~~~~~

The tick port is registered before any logic. A tick in cycle t reaches its link in cycle t + 1,
where a stream that has reached its slot steps its position by one, and the link compares its new
position with its thresholds in cycle t + 2.

A stream that has not yet reached its slot takes the tick's count difference to the slot base as
its position. The difference is formed in cycle t + 1 and reaches the link in cycle t + 2, one
cycle after the tick itself. When the same stream's next tick arrives in that cycle as a step, the
two are added. For example, if ticks of counts 1000 and 1001 of a stream arrive in cycles t and
t + 1 and the slot base is 1000, the stream holds position 0 from cycle t + 3 and position 1 from
cycle t + 4. No event, apply point or retune follows from a position below 0, so the table below
holds for every tick. Only the skew check reads such positions. In the diversity build it pauses
in any cycle in which one of the link's count differences is still on its way, so it never
compares a position that is one tick short, and a skew error can come a cycle later than the
positions alone would raise it.

=========================================== =============================================
what follows a tick in cycle t              cycle
=========================================== =============================================
hop records updated at an apply point       t + 3
``hop_regs_apply[k]``                       t + 3, for one cycle
new record's configuration                  t + 4
window event on ``hop_sched_event``         t + 4 at the earliest
retune request on the retune stream         t + 4 at the earliest
=========================================== =============================================

A search outcome taken in cycle r updates the record in cycle r + 1, and data events that it
closes can appear from cycle r + 3.

Window events
~~~~~~~~~~~~~

Every event carries the link, the kind, and the hop counter and epoch of the hop it belongs to.

* The sync window of the current hop closes when the link reaches position 95. The event is
  EV_SYNC with ``hop_sched_event_num`` of 1 and symbol 0.
* Data symbol d of the current hop closes when the link reaches position 119 + 40d + o, where o
  is the hop's offset. Data symbols close only once the hop's outcome is known. An outcome that
  arrives after the last sample of one or more data symbols closes all of them at once.
* Closed data symbols are reported as EV_DATA with the first symbol and the number of symbols.
  Symbols that close while an earlier data event of the same hop still waits in the queue are
  added to it, so one event can cover several symbols in either case.

For example, a hop with offset +5 whose outcome arrives when the link is at position 230 closes
data symbols 0 to 2 (last positions 124, 164 and 204) together. The event is EV_DATA, symbol 0,
num 3. Symbol 3 then closes on its own at position 244.

The port carries at most one event per cycle and has no ready. Each link queues its own events and
a rotating arbiter picks one queued link per cycle. Within a link, events leave in the order in
which they closed, which is symbol order, and the sync event of a hop always precedes its data
events. A link holds at most one sync and one data entry. At the rated input of the numerology
section an entry leaves within 64 cycles, long before another of the same kind can close, so no
event is ever lost. The checker asserts this.

Apply point and retune
~~~~~~~~~~~~~~~~~~~~~~

At the apply point of the numerology section, max(L - 1, 639 + o), the link performs in one cycle:
the hop counter advance and generator step, the switch to an armed set whose instant is the new
hop counter, the new record (with the configuration strobe on ``hop_regs_apply``), the retune
request for the new hop, the shift of the current record to the previous one, and the choice of
the new hop's slot length from the drift filter.

The new hop's frequency was found during the hop that ends. After every apply point and start the
link asks the shared ``blx_hop_set_select`` for the next hop's frequency, from the generator
state stepped once more and the active set, and again from the armed set when the armed change's
instant is the next hop. At the apply point it takes the answer on the set then in force. With all
40 frequencies in the set the frequency is the release's (hop-set section). The checker asserts
that the answer is in before every apply point. All data symbols of
the ending hop have closed by then, because the last one closes at 639 + o.

If a hop reaches position max(L - 1, 655) without a search outcome, it ends as a miss with offset
0. All its unclosed data symbols close in that cycle and the apply point follows at once. This
only happens when the scheduler fails to return an outcome, and the checker flags it.

Each link has at most one pending retune request. Pending requests are offered in rotating link
order, and TVALID stays high with TDATA unchanged until TREADY. TDATA is ``blx_retune_t``, with the
link, the frequency index and the hop counter of the link's current record at the time the request
is loaded onto the stream.

The request's wait is counted in samples of the link's first stream (antenna A). If 40 samples are
accepted before TREADY takes the request, ``hop_stats_events[k].retune_late`` pulses once, and the
request is still sent. If a new request becomes pending while the previous one has not yet been
put on the stream, the previous one is dropped and the new one takes its place. The dropped
request counts as late, unless it already has. A request that is already on the stream is always
completed, and the new one follows it.

Search outcomes
~~~~~~~~~~~~~~~

A result on ``pool_result`` is taken for link k when its hop counter and epoch equal those of
``hop_info_cur[k]`` and that hop's outcome is still unknown. Any other result is ignored and
flagged by an assertion. A restart can repeat the hop counter and epoch of an earlier run, but a
start is taken only on an idle link, whose search has returned, so no result of an earlier run
arrives after it. An assertion flags a result that arrives before the run's own sync window has
closed. A taken result has the following effects.

=================================== ===============================================================
outcome                             effect
=================================== ===============================================================
hit                                 offset recorded, misses cleared, drift filter updated, mode warm
miss of a warm hop                  offset 0, miss flag set, consecutive misses + 1
miss that reaches ``miss_limit``    as above, then mode cold, misses cleared, ``went_cold`` pulse
miss of a cold hop                  offset 0, miss flag set, misses unchanged
=================================== ===============================================================

``miss_limit`` is taken from the hop record's configuration, and 0 disables the return to cold
acquisition. The acquisition mode is used at the next apply point, so a link turns warm or cold
from its next hop on. The cold round of a new cold hop is 0 after a warm hop and otherwise steps
through 0, 1 and 2. Every taken result also pulses ``search_hit`` or ``search_miss``.

Commands
~~~~~~~~

=========== ==================================================== =======================================
command     effect                                               epoch
=========== ==================================================== =======================================
start       slot bases from ``boundary_a`` and ``boundary_b``,   advanced in the cycle after the command
            hop counter loaded, generator loaded from the seed
            and stepped once, active set from the start set,
            cold mode with round 0, slot length 640, drift 0,
            previous record cleared, first retune made pending,
            configuration strobe, pending cold restart
            cancelled
stop        position frozen, no further sync closes, apply       advanced in the cycle after the command
            points or retunes once the last tick ahead of the
            stop has been compared, a cold restart still
            pending after that comparison cancelled
cold        next apply point makes the new hop cold and          advanced at that apply point
            advances the epoch
=========== ==================================================== =======================================

A start whose start set holds fewer than 40 frequencies writes the first hop's frequency into the
record, and makes its retune pending, only when the set select answers, within 38 cycles of the
start. A start set of fewer than 20 frequencies is replaced by all 40 (hop-set section).

In the cycle after a start command, ``hop_run_start_valid`` is high for one cycle with the link on
``hop_run_start_link``, and ``hop_regs_start[k]`` is high beside the start's ``hop_regs_apply[k]``.
``hop_regs_start[k]`` is low at every apply point, so the register file tells the two strobes
apart by it. The scheduler's last admitted job and tracking's result slots of the link
are cleared by it, because a restart can bring back the hop counter and epoch of the old run's
last job. The epoch steps at every start and stop, so eight start and stop pairs with no job
between them do so.

Start is only issued by the register file while the link's idle bit is set. The boundaries must
lie ahead of the streams' counts when the start is taken, because a stream joins its slot at its
first sample whose count difference to its boundary is 0 or more. A tick of the same link in the
cycle of the start is already measured against the new boundaries.

A stop whose command is on ``regs_hop_cmd`` in cycle c ignores every tick from cycle c on. A tick in
cycle c - 1 still steps the position in cycle c, and the link compares it in cycle c + 1, so in that
cycle the sync close, the apply point and the skew check still work as for a running link. When that
tick was a count difference still on its way, the comparison comes a cycle later and is made then.
For a register write in cycle w the command is in cycle w + 1, and the sample of a tick in cycle c -
1 was accepted in cycle w - 2, so a stop reaches exactly the samples accepted in cycle w - 1 or
later. An apply point in the cycle after the stop writes the new hop record with the epoch of the
run that ended, makes its retune pending and strobes ``hop_regs_apply`` as usual, with
``hop_regs_start`` low, and a sync close there queues its search. The link is not idle in those
cycles.

Such an apply point also takes a pending cold restart, as it would without the stop. The stop
cancels the cold restart only when the comparisons after it are over and none of them made an
apply point. The new hop then carries the epoch of the run plus one, and the link's epoch ends one
higher still, because the stop has stepped it too. For example, with the link at epoch 1 before a
cold restart and a stop, the hop made in the stop's tail is cold with epoch 2 and STATUS shows
epoch 3. A stop written one cycle later meets the apply point in its own cycle and gives the same
numbers.

After a stop, a search outcome that is still outstanding is taken as usual and closes the data
symbols of the current hop whose last sample came before the stop. Windows that closed before the
stop are reported and served as usual. Several cold restarts before one apply point advance the
epoch once.

Status and statistics
~~~~~~~~~~~~~~~~~~~~~

=============== ===================================================================================
status field    meaning
=============== ===================================================================================
idle            registered: not running and past the comparisons after a stop,
                ``sched_link_busy[k]`` low, no queued or presented event, no outstanding search
                outcome or start frequency, and no command in that cycle
running         started and not stopped or halted by a skew error
locked          the last taken result was a hit and the mode is warm
cold            the mode is cold
skew_error      set by a skew error, cleared by start
epoch           the link's epoch
hop             the current record's hop counter
=============== ===================================================================================

``hop_stats_events[k]`` carries one-cycle strobes for ``search_hit``, ``search_miss``,
``went_cold``, ``retune_late`` and ``skew_error``. Its ``dropped`` field is always 0, because
the statistics take dropped symbols from the scheduler and the demapper.

Diversity build
~~~~~~~~~~~~~~~

In the diversity build, link k follows streams 2k and 2k + 1. When the two streams' positions
differ by more than 8 samples, the link raises a skew error. The check runs from the first tick
that brings either stream of the link to position 0 or beyond after a start. A stream that has had
no tick since the start counts as position -1 for this check. A skew error clears running, sets the
``skew_error`` status bit and pulses ``skew_error`` once. From then on the link closes no window,
reaches no apply point and takes no further positions, until a start re-bases both streams.

Links 16 to 31 do not exist in the diversity build. Their records, status, strobes and apply
strobes are 0, and they never raise an event or a retune.

Verification
------------

=================== ================================================================================
test                checks
=================== ================================================================================
ingest              counts, tile writes and ticks against a model, back-to-back beats of one stream,
                    TREADY in reset and during the context clear, a beat in the first ready cycle,
                    reset in mid-traffic
sample_buf          read data of ten clients exactly two cycles after the request, reads of the
                    address being written, the shared-tile flag
hop_seq             every window event, apply strobe, hop record and retune of 32 links against a
                    transaction model: offsets -16, 0 and +16, late outcomes closing several
                    symbols, hop counter wrap, generator seeds (including 0), drift and slot
                    lengths, misses to cold with cold rounds, stop, cold restart, restart in the
                    cycle of a tick, epochs, retune rotation, late and replaced retunes,
                    16 links closing in the same cycles, a restart after seven start and stop
                    pairs that repeats the epoch of the link's last data event, one run start
                    pulse per start, stops in the cycle after the tick that closes the sync
                    window or reaches the apply point, the same stop on a warm link with a cold
                    restart 4 to 16 cycles ahead of the last tick (cold hop, epochs and
                    STATUS), and ``hop_regs_start`` on every start strobe and on no apply point.
                    The diversity build runs beside it with lagging antennas and a skew error
                    followed by a restart.
=================== ================================================================================
