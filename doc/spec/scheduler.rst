Datapath scheduler
==================

The scheduler (blx_scheduler) decides which link uses the two shared resources next. The FFT path
(FFT, estimator, combiner, MMSE and demapper) takes one data job at a time and never stalls once a
job is in. The acquisition pool takes one sync search per free engine. Both are served
oldest-first, which is earliest-deadline-first because every request has the same budget for its
kind and events reach us in the order their windows close. We keep the order in an age matrix per
resource instead of comparing time stamps.

A link keeps the data windows that have closed but not been served as an ordered run, and at
most one search. The head of each run is looked up in the link's hop records and checked for
intactness. When its turn comes it is granted as an FFT job if it can still be read, or handed to
the demapper as a dropped symbol if it cannot. Either way every closed window leaves the scheduler
exactly once and in symbol order.

Ports
-----

======================== ===== ===================== ==============================================
port                     dir   type                  meaning
======================== ===== ===================== ==============================================
init_busy                in    1                     context clear running, nothing is granted
hop_sched_event_valid    in    1                     window event
hop_sched_event          in    blx_event_t           link, kind, hop, first symbol, epoch
hop_sched_event_num      in    4                     windows closed by an EV_DATA event, 1 to 14
hop_info_cur             in    blx_hop_info_t x 32   current hop record of every link
hop_info_prev            in    blx_hop_info_t x 32   previous hop record of every link
ingest_count             in    32 x 32               accepted samples per stream
trk_cfo_norm             in    24 x 32               carried CFO per link, copied into search grants
hop_run_start_valid      in    1                     a start was taken, one cycle
hop_run_start_link       in    5                     link of that start
sched_pool_grant_valid   out   1                     search grant, held until taken
sched_pool_grant         out   blx_search_t          search descriptor
pool_sched_ready         in    1                     an engine takes the grant in this cycle
pool_result_valid        in    1                     a search has finished
pool_result              in    blx_search_result_t   only the link is used here
sched_trk_job_valid      out   1                     FFT job granted, one cycle
sched_trk_job            out   blx_job_t             job descriptor
fft_sched_ready          in    1                     FFT offer, a job may be granted in this cycle
demap_sched_credit       in    1                     one output FIFO beat was read
demap_sched_done_valid   in    1                     a job's last beat was written into the FIFO
demap_sched_done_link    in    5                     link of that job
sched_demap_drop_valid   out   1                     dropped symbol, held until taken
sched_demap_drop_ready   in    1                     the demapper writes the dropped symbol now
sched_demap_drop         out   blx_drop_t            link, epoch, hop and symbol of the dropped window
sched_link_busy          out   32                    the link still has work in the scheduler or the path
sched_stats_dropped      out   32                    one-cycle pulse per dropped symbol of the link
======================== ===== ===================== ==============================================

The parameters are NUM_ANTENNAS (1 or 2), NUM_LINKS (32 / NUM_ANTENNAS, smaller only in the proof
harness) and RUN_W (27, the width of a run's window count). Links at or above NUM_LINKS drive zero
on every per-link output. Link k reads stream k in the single build and streams 2k and 2k+1 in the
diversity build.

The scheduler registers init_busy, the window event and ingest_count as they enter, and everything
below works on those registered copies. An event therefore takes effect a cycle after it is shown
on the ports, and a count is a cycle older than the port's when it is compared. The event decode
and the busy flag below are the only logic that sees the ports directly.

Runs of data windows
--------------------

An EV_DATA event carries the first closed symbol and the number of symbols closed with it. A link's
run is its oldest unserved window (hop counter and symbol index) and a count. An event on an empty
run starts it at the event's hop and symbol. An event on a non-empty run only adds to the count,
because the timebase raises the events of one link in symbol order. When the head is served it
moves to the next symbol, and the symbol after 13 is symbol 0 of the next hop.

Overwritten windows stay in the run until they are served as dropped symbols, so a run grows for
as long as the output stalls, and the interface sets no limit to a stall. The count is therefore
sized by the stream's own sample count. A link's windows close at least 40 samples apart on each
stream, so in the 2^32 samples before a stream's count wraps at most 107,374,183 windows close,
and 27 bits (up to 134,217,727) hold them. An assertion flags an overflow all the same.

Head lookup and intactness
--------------------------

The head's hop counter is compared with hop_info_cur and then hop_info_prev of the link. The first
valid record with the same hop counter supplies the slot bases, offset, frequency, configuration,
miss flag and epoch. The FFT window of data symbol d of that hop starts, on each stream s of the
link, at

   win_start_s = slot_base_s + 86 + 40 d + o

where o is the hop's offset (numerology section, slot layout). The FFT feed reads from 10 samples
before win_start (the cyclic-prefix samples for tracking, plus the fine shift), so the head is
readable when, for every stream of the link,

   ingest_count_s - (win_start_s - 10) + 16 <= 128

evaluated as a signed 32-bit difference. The 16-sample margin covers the read time at the
numerology section's input limits. Above them the ingest can still reach a window after its job
is admitted, and the FFT feed then stops reading it (FFT section, window read). The check itself uses the registered count and one sample
more, as explained below. A head whose hop has no record, because the window is older
than the previous hop, can never be intact. A head that has no record or is not readable is
served as a dropped symbol.

The lookup and the check run in a two-stage pipeline per link. The first stage finds the record
and the window's offset in the slot, and the second adds the slot base and compares with the
count. A run that an event starts is looked up from the registered event itself, so its head can
be admitted from the third cycle after the event on the ports. When a head is served, the next
head is looked up from the run's registers and can be admitted from the third cycle after the
admission.

Readability is judged on the registered count, which is ingest_count of two cycles before the
grant. A stream's count grows by at most one sample per cycle (the ingest accepts one sample per
cycle), so the scheduler tests

   ingest_count_s - (win_start_s - 10) + 16 + 1 <= 128

on that older count. This is never looser than the rule above on the count of the cycle before
the grant, and it is stricter by one sample when no sample arrived in the cycle between.
ingest_count may also run ahead of the tile writes, which only makes the check stricter.

Admission of data jobs
----------------------

A link's head is a candidate when all of the following hold:

* the context clear is over and the head has passed the lookup pipeline,
* the link has nothing in the FFT path (no job granted and not yet completed by
  demap_sched_done, and no dropped symbol waiting in the drop register), and
* for a job, no search of the link owns the link's tiles.

Among the candidates only the oldest in the age order may be admitted. A job needs an FFT offer
(fft_sched_ready) and output credits for all its beats (4 in QPSK, 8 in 16-QAM). One job is granted
per offer: after a job we grant the next one only once fft_sched_ready has been low for a cycle,
which the FFT ensures when the job arrives. A dropped symbol needs one credit and a free drop
register. At most one job or dropped symbol is admitted per cycle. When the oldest candidate lacks
credits nothing is admitted, so a 16-QAM job waiting for eight credits is not starved by younger
QPSK jobs that would take every freed credit. Heads that wait for their own link's previous job are
not candidates and block nobody.

A link enters the age order when its run becomes non-empty, behind every link already there. When
its head is served, the link keeps its place while the next window closed in the same event (a
late search outcome closes several windows together, and they are all equally due). Otherwise a
link whose run is still non-empty re-enters at the back. Links that enter in the same cycle (a
re-entry and a new event) are ordered by link number starting at a pointer, and the pointer moves
up by one after every such tie. A request that is not yet a candidate keeps its age. The age
matrix writes a new place in the cycle after the link enters. That is safe because the link cannot
be a candidate in that cycle, and the order among links that enter together is unchanged.

The scheduler starts with 64 credits after reset, one per output FIFO beat. It reserves the beats
of a job or dropped symbol at admission and gets one back per demap_sched_credit pulse.

The job descriptor (blx_job_t) is registered and shown for one cycle on sched_trk_job_valid, the
cycle after admission:

============= ======================================================================
field         value
============= ======================================================================
link          link of the head
epoch         epoch of the matching hop record
hop, symbol   the head's hop counter and symbol index
freq, cfg     frequency index and configuration of the matching hop record
acq_miss      miss flag of the matching hop record
win_start_a   win_start of antenna A, before tracking's fine shift
win_start_b   win_start of antenna B in the diversity build, zero in the single build
first_of_hop  set when the link has admitted no job since reset or since its last start, or
              when the hop counter or the epoch differs from those of the link's last
              admitted job
============= ======================================================================

Dropped symbols do not count as admitted jobs for first_of_hop, so the first job of a hop is flagged
even when the hop's earlier symbols were dropped. A start (hop_run_start_valid with the link) clears
the link's last admitted job, because restarts can bring back the hop counter and epoch of that job.
The 4-bit epoch steps at every start and stop, so eight start and stop pairs with no job between
them do so. The hop sequencer takes a start only on an idle link, whose jobs have all completed, so
no job of the old run is admitted after the clear. The job holds the link's FFT path until
demap_sched_done_valid names the link, and the link can have its next head admitted from the cycle
after.

A dropped symbol is loaded into the drop register in the cycle after admission and
sched_stats_dropped pulses for its link in that cycle. The demapper writes it into the output FIFO
in the cycle it raises sched_demap_drop_ready, so the handshake is the completion and the link is
free again from the next cycle. Because it waits for the link's FFT path like a job, it lands in
its place in the link's order.

Searches
--------

An EV_SYNC event makes the link's search due. In the second cycle after the event on the ports we
copy what the grant needs from hop_info_cur of the link, and from the cycle after that the search
is in the search age order. A
search is a candidate while the link has no job in the FFT path. The oldest candidate is loaded
into the grant register when the register is empty or is being taken in the same cycle, unless
the same link is admitted an FFT job in that cycle, in which case the search waits for the job.
The grant stays on sched_pool_grant until pool_sched_ready.

================= =====================================================
field             value
================= =====================================================
link, epoch, hop  the event's link and hop, the record's epoch
freq              the record's frequency index
cold, cold_round  the record's acquisition mode
win_start_a/b     slot_base_a/b + 32, the first sample of the sync window
gain_a/b          the record's configured gains
threshold         the record's acq_threshold
cfo_norm          trk_cfo_norm of the link in the cycle the grant is loaded
intact            the sync window is still readable, below
================= =====================================================

The link's tiles belong to the search from the load until a pool_result with the link's number,
and no FFT job of the link is admitted in that time. Each link has at most one search open, and an
assertion flags an EV_SYNC for a link whose previous search is still open.

Every search is granted, even when its window is no longer readable by the time its turn comes,
because the timebase needs an outcome for every hop before it can close the hop's data windows.
The grant's intact bit says whether the window is still readable: for every stream of the link,
the stream's registered count is at most win_start + 111 (128 samples less the 16-sample margin
and the one sample that the count register may lag). The bit is judged on the registered counts
of the cycle before the grant is loaded or, while the grant waits for an engine, of the cycle
before each cycle of the wait, so the count it uses is never more than two cycles old when the
pool takes the grant. A search whose intact bit is clear is always a miss. At the numerology
section's input limits this never happens: the sync window stays readable for 48 samples (3,072
cycles at the fastest rate) after it closes, against the search wait bound below. The bit covers
the window up to the grant. While the engine reads, it watches the window on its own and ends the
search as a miss if the ingest reaches it first (acquisition section).

Busy flag
---------

sched_link_busy is registered. It is set from the cycle after a window event of the link until the
link's run is empty, its search is closed, its FFT job has completed and its dropped symbol has
been taken. The timebase uses it to decide when a stopped link is idle.

Wait bounds
-----------

A request's wait is counted from the cycle it becomes a candidate until its admission, and a data
request's wait skips cycles in which the oldest candidate lacks credits. With J = 32 x NUM_ANTENNAS
cycles per job, N links and E windows of other links that were closed in the same event as
another window of their link and are still waiting, the FFT wait is at most

   W_fft = (N - 1 + E) J + 2 J + 8 cycles

Each older request is served once before ours, except same-event windows that keep their place, and
each takes at most J cycles of the FFT. The FFT may be busy with a running and a waiting job when
we become a candidate, which is the 2 J. The 8 cycles cover the wait from one grant to the next
offer and the drop handshake. With one window due per link, which is normal operation, E is 0, and
W_fft is 1,064 cycles in the single build (N = 32, J = 32) and 1,096 cycles in the diversity build
(N = 16, J = 64).

A search waits for at most the searches ahead of it, four engines at a time, each engine taking at
most 300 cycles per search:

   W_search = ceil((N - 1) / 4) x 300 + 4 cycles

which is 2,404 cycles in the single build and 1,204 in the diversity build. The bound assumes the
pool raises pool_sched_ready within a cycle of an engine finishing. The scheduler checker counts
both waits per link and asserts both bounds in every simulation.

Timing
------

================================================ ===========================================
event in cycle t                                 effect
================================================ ===========================================
EV_DATA on an empty run                          head in t + 2, admissible from t + 3
admission of a job or dropped symbol             the run's next head admissible from t + 3
admission of a job                               sched_trk_job_valid in t + 1, next job from t + 2
                                                 if fft_sched_ready was low in t + 1
admission of a dropped symbol                    sched_demap_drop_valid and sched_stats_dropped in t + 1
demap_sched_done_valid or drop handshake         the link's next head admissible from t + 1
EV_SYNC                                          search a candidate from t + 3
search loaded                                    sched_pool_grant_valid from t + 1
demap_sched_credit                               credit usable from t + 1
================================================ ===========================================

Verification
------------

The unit test (dv/unit/scheduler) runs 32 links with a model of the timebase, four engines, an
FFT that makes offers as the FFT section describes, the output FIFO with random TREADY, and a
cycle model of the rules above. Every cycle it compares admissions, descriptors, dropped symbols,
drop pulses and the search grant with the model, and a per-link scoreboard checks that every
closed window leaves once and in order. The phases are full load with all 32 links closing their
windows together, random offsets with drop-port stalls, a long output stall in which the oldest
16-QAM jobs hold back younger QPSK ones, one stream overflowing while the others are at their
deadline, an output stall that lets one link's run pass 4,200 windows, with that link's stream at
one sample per cycle and the others paused, and a restart of one idle link at the hop counter and
epoch of its last admitted job, whose first job must be a first-of-hop job. It runs on three seeds.

The proof harness (formal/sched) checks, at two links with one engine, an FFT that takes a job at
most every 3 cycles and searches of at most 2 cycles, that every job and dropped symbol is its
link's oldest window, that no window is granted twice, that a link's tiles never have two owners,
that the reserved beats never exceed the FIFO, and that the FFT wait stays within 6 cycles and the
search wait within 5. Those are the longest waits the harness reaches, and a cover run of depth 26
found none longer. The harness first asserted 9 and 8 cycles (N J + 3 and ceil((N - 1) / E) (S + E +
1) + 4), which no wait reached, so a fault that added up to three cycles to a wait would have
passed. Events there carry one window each. The proof is bounded at a depth of 18 cycles, which
follows every wait that begins by cycle 10 past its bound, and it is not an unbounded proof. The
same properties are asserted as concurrent SVA in blx_scheduler_checker in every simulation, with
the bounds above for the full build. How close the full build comes to those bounds has not been
measured. The harness leaves its start input free, so the proofs also hold with starts at any
time.
