Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the
plan. Each row is a case they worked through that broke the plan, its severity, the fix that
the specification now carries, and the test or run that covers it. A covering test is named only
once it exists and runs in make test. Where it does not exist yet, the row says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - R1
     - Hop-aligned links close data symbol 13 together and most of them are granted after the
       next hop boundary. Deriving the CFO at grant from the live hop would scale it by the
       wrong frequency, so a link's LLRs would change with load.
     - high
     - Every hop-dependent value is taken from the record of the symbol's own hop. The CFO and
       loop terms come from the link's tracking state, which only that link's jobs change in
       symbol order, and a hop's search result waits for that hop's first data job.
     - top_load and top_load_div compare a link alone and beside hop-aligned loaded, noisy and reacquiring neighbours, bit for bit. top_hop_in_flight checks, from the scheduler and hop sequencer ports, symbols whose hop boundary fell between their job's grant and completion against the model. The tracking unit test checks the CFO carried across hops.
   * - R2
     - A link is stopped while its search runs and then restarted. The old result lands on the
       new session's timing and CFO, depending on load.
     - high
     - Per-link epoch on grants, descriptors, results and feedback. Start is taken only while
       the link is idle, so nothing of an older session is in flight. Stop completes every
       window that closed before it, and cold restart acts at the next apply point.
     - top_stop and top_cold at the top level. The hop sequencer unit test covers start, stop and cold restart with epochs, and the register file test a start refused while not idle.
   * - R3
     - Output backpressure or a fast stream closes a fourth window while three wait, and a
       bounded queue refuses it. Dropped jobs then run on overwritten samples and feed garbage
       back.
     - high
     - Closed windows are an ordered run per link. A window that can't be read intact becomes a
       dropped symbol in its place, with no FFT use and no feedback.
     - top_overflow (one stream overfed, every neighbour within 1,500 cycles meanwhile) and top_stall (output stall past a slot). The scheduler unit test has an overflowing stream.
   * - R4
     - A diversity link's antenna B pauses and bursts, and antenna A's window is overwritten
       before any job exists.
     - medium
     - Intactness is judged from the counts of every stream of the link. A skew bound of 8
       samples raises an error and stops the link's windows until restart.
     - top_skew_div and top_skew_div_lag10 (lags of 4 and 10 samples), top_skew_one_div (antenna B's signal one sample behind and one ahead of A's) and the hop sequencer unit test. A search on an overwritten window is a miss through the grant's intact bit, covered by the acq_pool and scheduler unit tests.
   * - R5
     - A start written in the first cycle after reset is wiped by the per-link context clear.
     - medium
     - No port accepts a transfer until the context clear is done.
     - top_reset, with accesses in the first accepting cycle, and the regfile, ingest and common_init_seq unit tests.
   * - R6
     - The +1 fine-timing hypothesis needs the sample after the one that closed the symbol, so
       alone and under load the window moves in different cycles.
     - high
     - The FFT window ends two samples inside the cyclic prefix, the symbol closes on its own
       last sample, and no reader reads past it. An assertion checks every feed read against
       the stream's count.
     - The feed checker asserts every read against the stream's count in every test that runs the FFT. top_load compares results alone and under load.
   * - R7
     - A retune issued late in the slot puts the last data symbol on a settling synthesizer,
       depending on the link's place in the rotation.
     - medium
     - The retune is issued at the apply point, one guard symbol ahead of the sync symbol. A
       request not accepted within 40 samples is counted late.
     - The RF model checks every retune in every top-level test. top_retune_late and the hop sequencer unit test cover rotation and late requests.
   * - R8
     - A one-sample window move or a hop's first symbol compares pilots against a reference
       with another phase slope or channel, and the CPE loop reads a random angle.
     - medium
     - Stored pilots are rotated by their known phase steps on a window move, and a hop's first
       data symbol makes no loop update.
     - The equalizer unit test (window moves with smoothing on, first symbol of a hop), the tracking unit test (no loop update on a hop's first symbol) and top_smooth.
   * - R9
     - A lone diversity link came to about 191 to 194 of its 200 cycles.
     - high
     - Nulls and pilots are captured at the core output, one Newton-Raphson iteration with a
       seed table, and an age order in the scheduler.
     - top_latency, top_latency_middle, top_latency_upper, top_latency_div and top_latency_div_upper take every link of the build alone in turn over every offset, both modulations and every phase of the closing sample against the FFT's offers.
   * - R10
     - Back-to-back jobs rewrite a bin-buffer half 32 cycles after its last write, which
       overwrites unread bins under load.
     - high
     - The 20 data bins are read within 32 cycles of the last write, and an assertion checks it.
     - top_full_load with back-to-back jobs, the bin-buffer assertion of the FFT checker, and the FFT unit test.
   * - R11
     - A search centred on the last hop's measured timing misses when offsets jump from +16 to
       -16 between hops.
     - high
     - Every search is centred on the scheduled slot, which a slow drift filter moves by at most
       one sample per hop. A hop's offset places only its own data symbols.
     - top_acq_8db (2,016 hops at 8 dB with offsets drawn per hop), the acq_pool unit test (2,000 searches) and the drift filter cases of the hop sequencer unit test.
   * - R12
     - Linear interpolation across 7 to 8 bin pilot gaps fails with a one-sample delay.
     - high
     - A constant delay-domain interpolation matrix that is exact over the stated delay range.
     - top_e2e (two-path channel at 30 dB, bit-exact against the model), the equalizer unit test and the EVM comparison of the ref_model self-test.
   * - R13
     - At the port's full rate a sync window is overwritten before 31 cold neighbours finish.
     - medium
     - The specification states the fastest per-stream input (1 sample per 64 cycles on
       average, bursts of 8) for which the guarantees hold.
     - top_load and top_full_load run at one sample per 64 cycles.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - S1
     - With an offset of +16 the last data symbol of a hop ends 15 samples into the next slot,
       but the retune and a new gain took effect at the slot boundary, so the symbol's tail
       came from the wrong frequency with no flag.
     - high
     - The hop is handed over at the apply point, the later of the slot's last sample and the
       close of data symbol 13. The gain is applied per hop by the readers, so it can't step
       inside a window. The channel model follows accepted retunes.
     - top_late_symbol (offset +16, the front end retuning on acceptance, a gain change) and the apply-point cases of the hop sequencer unit test.
   * - S2
     - Discarding everything of an older epoch after a cold restart loses symbols that closed
       before it but were still queued under load, and after a stop a window can wait forever
       for a discarded search result.
     - high
     - Work from before a command stays valid and is output. A cold restart only makes the next
       hop's search cold, and start needs an idle link. An epoch mismatch can then only mean a
       fault, which an assertion flags.
     - top_stop and top_cold, and the stop and cold restart cases of the hop sequencer unit test.
   * - S3
     - When a hop's first data symbol is dropped, its first-of-hop flag is lost, and the next
       symbol smooths against the previous hop's pilots and misses the new search result.
     - high
     - The scheduler sets first-of-hop at grant, when the job's hop or epoch differs from the
       link's last admitted job or the link has been started since. Tracking and the estimator
       both use it.
     - top_stall (symbol 0 of a hop dropped and symbol 1 processed, against the model) and the scheduler unit test.
   * - S4
     - After a stall, QPSK jobs keep taking the few freed output credits and an older 16-QAM
       job waits until its window is overwritten.
     - medium
     - While the oldest job lacks only output credits, no younger data job is admitted.
     - The scheduler unit test (a long output stall with a 16-QAM job held against younger QPSK jobs). top_stall checks it at the top through a monitor bound to the scheduler's ports, and fails if the case never arises.
   * - S5
     - After a long output stall, dropped symbols of old hops need that hop's modulation and
       miss flag, which are no longer stored.
     - medium
     - A dropped symbol is a one-beat packet with the modulation and miss fields zero, and its
       hop and symbol numbers come from the run.
     - top_stall checks the header of every dropped packet, and the demapper and scheduler unit tests cover dropped packets.

Review of the later work
------------------------

The plan for the work after the first release (acquisition over multipath and decision feedback
in the equalizer) was reviewed the same way, by a reviewer who had the requirements, the plan
and the released specification.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - L1
     - With the timing at the start of a four-lag window, taps land at 0 to +3 from it, and +3 is
       outside the interpolation's range of -1 to +2. Two paths two samples apart pick the early
       window on most hops, and a flat channel at 8 dB on some, so the first data symbols of such
       hops leave with confident wrong LLRs while the hop counts as acquired.
     - high
     - The timing is one sample after the earliest strong lag of the peak window (acquisition
       section), so every path that the window gathers sits at -1 to +2 from it, and a weaker
       echo up to three samples late does too.
     - acq_pool counts a hit that leaves a path outside -1 to +2 as not acquired, in cases with
       echoes of 0.33 and 0.5 one and two samples late, equal paths 1 to 3 apart and paths at
       both ends of the span, and an equal-path case fails on any such hit. top_acq_multipath and top_acq_multipath_div check every acquired hop's
       first data symbols against the hop's later symbols, and fail today for the reason in the
       README's known issues.
   * - L2
     - At 15 dB the 3-degree steady test on the common phase step passes on about a quarter of
       symbols, so clearing the decision-directed state on every unusable step would clear it on
       three symbols in four.
     - high
     - The state is cleared only at the hop start and on a dropped or burst symbol, and an
       unusable step skips the blend but keeps the state.
     - top_track_breaks and top_track_breaks_div hold the model's state after every job to the
       rule of the channel tracking section, with every equalized bin bit-exact against the
       model, over hops sent through a digital gain of 2/256 where no step of the hop is valid
       (every such hop keeps the state over its 13 later jobs without blending), and over hop
       starts, drops, bursts and window moves. In top_track_gain and top_track_gain_div the
       model blends 928 of 1,120 and 1,040 of 1,232 jobs at 15 dB, nearly every job from a hop's
       third on, although the steady test fails on most of them.
   * - L3
     - A burst symbol still sends its common phase and timing vote to tracking. Its angle is
       random, so the loop frequency moves by up to about 2 kHz for the rest of the hop.
     - high
     - A burst symbol's CPE goes to tracking marked as a burst, which makes no loop update, and
       its timing vote is held until that CPE and then dropped (tracking section).
     - The tracking unit test sends burst CPEs and checks the loop and the shift against its
       model. top_erase_burst and top_erase_burst_div compare the CSI and wrong signs of the
       symbols after a burst with the same run without it.
   * - L4
     - The normalized decision error carries the channel estimate's noise scaled by the point's
       power, so a fixed threshold erases 1 to 7 percent of clean bins, outer 16-QAM points
       most.
     - high
     - The bin test is scaled per data bin and decision magnitude by a factor table, no bin is
       erased while the noise estimate rests on one symbol, and the false erasure rate is a
       stated target (equalizer section).
     - eq_decision checks the factor table and the limit compare on each side for every shift.
       top_erase_clean_8db, top_erase_clean_30db and their diversity lines count the erased
       bins of clean links (outer 16-QAM points and first symbols apart) against 0.1 percent.
   * - L5
     - A burst on a hop's first data symbol seeds the hop's noise estimate and leaves it 6 to 17
       dB high for the rest of the hop.
     - high
     - The first data symbol of a hop is judged against the estimate carried over from the
       previous hop, and after a burst there the next clean symbol updates that estimate instead
       of restarting it.
     - The equalizer unit test has bursts on a hop's first symbol. top_erase_burst and
       top_erase_burst_div put a three-symbol burst on a hop's first data symbol and check the
       CSI of the symbols after it against the run without the burst.

Review of the unbiased CFO and of hop-set blacklisting
------------------------------------------------------

The sections on an unbiased fractional CFO and on hop-set blacklisting were reviewed the same
way, against the requirements and a small float model of the search written from the
specification.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - F1
     - Correcting the cross term with the partial-correlation matrices of the winning window
       misses the ordinary echo, whose lag is not strong, in most searches and leaves about as
       much CFO as the release. Taking the timing's lags instead lets C2 read the prefix of data
       symbol 0.
     - high
     - The sync body is two equal 16-sample halves on the even bins, and both halves are
       correlated with the first 13 samples of one reference, so C2 = exp(j 16 w) C1 holds
       exactly for every set of paths up to three samples apart (acquisition section).
     - The float model's noise-free runs (scripts/acq_threshold_stats.py) give no CFO error on
       the flat, echo and two-equal-path channels. acq_pool checks the noise-free mean and worst
       error on all three channels and the rms at 30 dB. top_acq_cfo and top_acq_cfo_div hold
       the CFO left at 30 dB to 300 Hz rms on each channel and on cold hits, and top_acq_cfo_8db
       and top_acq_cfo_div_8db hold the 8 dB figures to the release's plus 10 percent.
   * - F2
     - The matrices depend on the residual CFO itself, so a cold search with up to 20 kHz left
       reads several hundred Hz off, and more on two paths.
     - high
     - With two equal halves the relation is exact at every CFO, so no matrix or refinement is
       needed and cold searches keep their 300-cycle bound.
     - The cold rows of acq_pool (noise-free at -20 to +20 kHz, and the total CFO of every
       hypothesis), and the cold sets of top_acq_cfo and top_acq_cfo_div.
   * - B1
     - With the measurement at the hop's last packet and the aging at the apply point, a link
       alone and the same link beside 31 neighbours update their scores in a different order,
       and end with different proposals.
     - high
     - Every table update of a hop, measurement and return alike, runs once after the hop's last
       packet, with the hop's own set and settings. Nothing moves at the apply point (hop-set
       section).
     - hop_quality checks every table write against the model in the order of the hop ends.
       top_hopset_load and top_hopset_load_div compare a link's LLRs, retune requests, scores,
       proposal and proposal count alone and beside 31 loaded and interfered neighbours, with the
       proposal held at its floor of 20, and top_load_quality, top_random_quality_1 and their
       diversity lines compare every score and proposal with the model under load.
   * - B2
     - A start loaded the set register that holds the armed set, so a link restarted long
       before an agreed instant hops on the new set while the body pack stays on the old one.
     - high
     - A start loads the active set from a separate start-set register and keeps an armed change
       whose instant lies 1 to 2^15 - 1 hops past the start's hop counter.
     - hop_set_ctrl checks starts before and after an armed instant against the model, and
       top_hopset_restart and top_hopset_restart_div restart links 300 hops and one hop before an
       instant, at it and 5 hops after it, each coming back on the transmitter model's set.
   * - B3
     - Aging by s - (s >>> k) stalls below a level and never returns a frequency for large k,
       and one frequency aged per hop makes the return time depend on the set's size.
     - medium
     - A per-frequency hold count in units of 40 hops, stepped by a pointer that visits every
       frequency once in 40 hops, sets the score to a return value below T_good when it reaches
       zero. A hold time of zero turns the return off.
     - hop_quality checks that a frequency proposed out with a hold time of H returns between
       40(H - 1) + 1 and 40H hop ends later, as the pointer's position decides, goes out again
       while it stays bad, and never returns with a hold time of zero. top_hopset_return and
       its diversity line show the return at the top level for a hold time of one pointer
       visit.
   * - B4
     - A link that is bad everywhere pushes every score past T_bad, and the first 20
       frequencies to cross are proposed out at random.
     - medium
     - A frequency goes out only above T_bad and above the link's mean in-set score by a margin,
       and a miss whose window energy is at the noise floor is not booked.
     - hop_quality runs a link with its body pack off and a link with a uniform error for 3,000
       hops each and requires no proposal change. It also checks that a quiet miss books nothing.
       top_hopset_return runs two links with the body pack off and two at a uniformly low SNR
       for 24 hops, which shows their hops booked and nothing proposed out, far short of the
       margin's long-term test.
   * - B5
     - The 40-bit proposal is read in two words, so a change between the reads can show a set
       of 19.
     - medium
     - The snapshot holds both words of one proposal until both are read.
     - hop_quality reads snapshots across proposal changes and checks that every pair holds as
       many frequencies as its size field says, and never fewer than 20. top_hopset_return
       reads snapshots across every hop end, 10 of 176 of them across a proposal change.
