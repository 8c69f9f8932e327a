Formal proofs
=============

We prove with SymbiYosys, at small sizes, the properties that simulation misses most easily: that
the shared FIFO and the sample path lose, duplicate and reorder nothing, and that the scheduler
keeps its order and wait bound. Every proof is a harness module in ``formal/<unit>/`` that
instantiates the real RTL, drives its inputs freely, and checks immediate assertions on what
comes out. The harnesses are read through ``read_slang``, which takes immediate assertions but no
SVA sequences, so the same properties also stand as concurrent SVA in the bound checkers, where
the simulator runs them (see the last section).

Running the proofs
------------------

``make formal`` runs every task of every ``formal/*/*.sby`` file, each in its own folder under
``build/formal``, and prints one line per proof and a final count of passed and failed proofs.
Only a pass counts. A proof that ends undecided (``UNKNOWN``), in an error or in a time-out is a
failure. ``FORMAL_JOBS`` sets how many proofs run at once and ``FORMAL_TIMEOUT`` the limit of one
proof in seconds (1,800 by default). CI runs the target. The listing below is from one run in a
work tree with two proofs at a time, while synthesis ran beside it on three cores.

.. code-block:: text

   $ make formal
   PASS     fifo/fifo/depth4_induction           k-induction depth 8, smtbmc yices, 5 s
   PASS     fifo/fifo/depth3_induction           k-induction depth 8, smtbmc yices, 7 s
   PASS     fifo/fifo/depth4_pdr                 unbounded, abc pdr, 36 s
   PASS     fifo/fifo/depth4_cover               cover depth 16, smtbmc yices, 2 s
   PASS     ingest/ingest/induction              k-induction depth 6, smtbmc bitwuzla, 285 s
   PASS     ingest/ingest/cover                  cover depth 12, smtbmc bitwuzla, 25 s
   PASS     sched/sched/prove                    bmc depth 18, abc bmc3, 157 s
   PASS     sched/sched/cover                    cover depth 18, smtbmc yices, 17 s
   8 passed, 0 failed

The FIFO and ingest harnesses follow the same rules:

* Reset is asserted in the first cycle and is a free input afterwards, so every proof also covers
  a reset in mid-traffic.
* A value that the solver picks once, such as the watched stream, is a register with no reset
  and no initial value that only reloads itself.
* Invariants on internal state, which k-induction needs, sit under ``BLX_FORMAL_INVARIANTS``. A
  task without the macro proves the port properties alone.
* A cover task shows that the corners the properties are about are reachable under the
  assumptions, so a pass is not vacuous.

The proof kinds are k-induction (``smtbmc``, the depth is the induction length and a pass holds
for every cycle), PDR (``abc pdr``, unbounded, with no depth), bounded model checking (a pass
holds for the stated number of cycles after reset) and cover.

Shared FIFO
-----------

The harness instantiates ``blx_sync_fifo`` at a depth of 4 and 3 entries and a width of 8 bits.
The depth of 3 is there because the pointers then wrap short of a power of two. The harness keeps
its own occupancy from the handshakes and tags two words. The solver may put the first tag on
any push and the second on any later push. A tag records its word and the number of words ahead
of it, which every pop lowers by one, and the pop at which that number is zero must present the
tagged word. The data is free, so a lost, duplicated or reordered word gives a wrong word at one
of the tags. For example, if the FIFO dropped a word between the two tags, the second tagged word
would reach the head while one word was still counted ahead of it, and the pop that the harness
expects to show it would show the word behind it instead.

.. list-table:: Properties of ``blx_sync_fifo``
   :header-rows: 1

   * - Property
     - Assertion
   * - occupancy
     - ``count`` equals pushes minus pops and never exceeds ``DEPTH``
   * - full
     - ``in_ready`` is low exactly when the FIFO holds ``DEPTH`` words, so no push is accepted
       while full and none is refused otherwise
   * - empty
     - ``out_valid`` is high exactly when the FIFO holds a word, so nothing is popped while empty
   * - each word once and in order
     - each tagged word leaves once, with its own data, after every word pushed before it and
       before every word pushed after it
   * - held head
     - after a cycle with ``out_valid`` high and ``out_ready`` low, ``out_valid`` is still high
       and ``out_data`` is unchanged

The internal invariants are that the storage slot of each tagged word (the read pointer plus the
words ahead of it) holds that word, that both pointers stay below ``DEPTH``, and that the write
pointer lies the occupancy ahead of the read pointer.

.. list-table:: Proofs of ``formal/fifo/fifo.sby``
   :header-rows: 1

   * - Task
     - Size
     - Kind
     - Depth
     - Result
   * - ``depth4_induction``
     - 4 words of 8 bits
     - k-induction
     - 8
     - pass, 5 s
   * - ``depth3_induction``
     - 3 words of 8 bits
     - k-induction
     - 8
     - pass, 7 s
   * - ``depth4_pdr``
     - 4 words of 8 bits, port properties only
     - PDR
     - unbounded
     - pass, 36 s
   * - ``depth4_cover``
     - 4 words of 8 bits
     - cover
     - 16
     - pass, all three corners reached by step 5

The corners covered are a push and a pop in one cycle, a push offered while full in the cycle of a
pop, and the second tagged word leaving with data that differs from the first.

Ingest and sample buffer
------------------------

The ingest takes its sizes from the shared package, so this harness runs the real
``blx_ingest`` with 32 streams and 32-bit counts, feeding the real ``blx_sample_buf`` with its 32
tiles of 128 words and ten read clients, as in the top. The tiles are built on their macros
(``BLX_USE_MACROS``) from our model of ``fakeregfile_128x64``. The solver picks a watched
stream and a watched tile address once. The harness counts the beats accepted on the watched
stream from the port, carries every accepted beat (stream, count and data) two cycles to where its
write must appear, and keeps the last word written at the watched address of the watched tile. A
free watched stream and address make the proof hold for every stream and word.

The assumptions on the inputs are the scheduler's rule that no two clients read one tile in the
same cycle, and the intactness rule's consequence that no client reads a word in the cycle the
ingest writes it. The proof therefore holds whatever a macro returns for such a read. ``init_busy`` is free, so the proof does not depend on how long the context
clear lasts.

.. list-table:: Properties of the ingest and sample buffer
   :header-rows: 1

   * - Property
     - Assertion
   * - held off
     - ``s_axis_sample_tready`` is low while ``rst_n`` is low or ``init_busy`` is high
   * - never refused
     - ``s_axis_sample_tready`` is high in every other cycle but the first after reset
   * - counted once
     - ``ingest_count`` of the watched stream equals the beats accepted on that stream, less one
       while the latest of them is in the accept stage
   * - written once
     - every accepted beat gives exactly one write and one tick, two cycles after acceptance, with
       its stream and its sample (Q from ``tdata[27:16]``, I from ``tdata[11:0]``), and there are
       no other writes or ticks
   * - address and tick count
     - the n-th beat of a stream (counting from 0) is written at address n mod 128 and its tick
       carries n
   * - read back
     - a read of the watched word returns the last word written there, exactly two cycles after
       the request

The internal invariant is that the watched word of the watched tile's macro model holds the last
word written there in its low 24 bits.

.. list-table:: Proofs of ``formal/ingest/ingest.sby``
   :header-rows: 1

   * - Task
     - Size
     - Kind
     - Depth
     - Result
   * - ``induction``
     - 32 streams, 10 read clients
     - k-induction
     - 6
     - pass, 285 s
   * - ``cover``
     - 32 streams, 10 read clients
     - cover
     - 12
     - pass, all three corners reached by step 7

The corners covered are two beats of the watched stream in consecutive cycles, a read of the
watched word in a cycle in which another word of its tile is written, and the return of that read
while another stream writes the same address of its own tile.

Scheduler
---------

The harness instantiates the real ``blx_scheduler`` at two links with 3-bit run counters, and
models one acquisition engine and the FFT around it. It checks that every job and dropped symbol is
its link's oldest window, that no window is granted twice, that a link's tiles never have two
owners, that the reserved beats never exceed the output FIFO, and that both waits stay within the
longest waits that are reachable at this size. Its own view of each link is built from the ports
(events, grants, completions, search results and credits), and events carry one window each.

.. list-table:: Size of the scheduler proof
   :header-rows: 1

   * - Item
     - Value
   * - links, engines
     - 2, 1
   * - FFT
     - holds its offer until a job lands, then drops it for a cycle, so J = 3 cycles per job
   * - search in the engine
     - 1 to 2 cycles, S = 2
   * - run counter (``RUN_W``)
     - 3 bits, at most 6 windows waiting per link
   * - events
     - hop counter 0 or 1, epoch 0
   * - output credits
     - the full pool of 64 beats
   * - FFT wait bound
     - 6 cycles, reached
   * - search wait bound
     - 5 cycles, reached

The waits are counted as in the scheduler checker. A data wait counts the cycles in which the head
is due (three cycles after the event that starts a run, and three after the admission of the
window before it), not in the FFT path, and the output FIFO has room for a 16-QAM job. A search wait counts
the cycles in which the search is due and neither in an engine nor blocked by its link's job.

The bounds are the longest waits reachable at this size. The harness first asserted 9 cycles
(N J + 3) and 8 cycles (ceil((N - 1) / E) (S + E + 1) + 4), which no wait reached, so a fault that
lengthened a wait by up to three cycles passed the proof. A cover run of depth 26
reached an FFT wait of 6 cycles at step 16 and a search wait of 5 cycles, and no FFT wait of 7 or
search wait of 6 within the 26 cycles. The proof therefore asserts 6 and 5 cycles, and its cover
task reaches both, so a bound that is not reached would fail the cover and a wait one cycle
longer fails the proof.

A bounded proof holds only for the cycles it covers, so the depth must hold the bounds. A wait can
begin at cycle 4 after reset at the earliest, so at a depth of 18 every wait that begins by cycle
10 is followed past its bound. The proof is not unbounded. A run of depth 22 had reached step 17
after 100 s on a loaded machine, with each step taking about twice as long as the one before, and
an unbounded run (``abc pdr``) of an earlier form of this harness did not finish within 15
minutes.

.. list-table:: Proofs of ``formal/sched/sched.sby``
   :header-rows: 1

   * - Task
     - Kind
     - Depth
     - Result
   * - ``prove``
     - bounded model check (``abc bmc3``)
     - 18
     - pass, 157 s
   * - ``cover``
     - cover (``smtbmc yices``)
     - 18
     - pass, 17 s, a search wait of 5 cycles at step 13 and an FFT wait of 6 cycles at step 16

Faults that the proofs catch
----------------------------

Each proof was run against copies of the RTL with one fault each, as a bounded model check with
the internal invariants left out, so that only the port properties could catch the fault. The
FIFO runs were 14 cycles deep, the ingest runs 12 and the scheduler run was its own proof of
depth 18. Every fault failed a property.

.. list-table:: Faults
   :header-rows: 1

   * - Block
     - Fault
     - Property that failed
   * - FIFO
     - ``in_ready`` tied high
     - full
   * - FIFO
     - ``in_ready`` low one word early
     - full
   * - FIFO
     - storage written on ``in_valid`` instead of an accepted push
     - held head
   * - FIFO
     - read pointer wraps at ``DEPTH - 2``
     - each word once and in order
   * - FIFO
     - ``count`` not lowered by a lone pop
     - occupancy
   * - FIFO
     - ``out_data`` read at the write pointer
     - each word once and in order
   * - FIFO
     - ``out_valid`` tied high
     - empty
   * - FIFO
     - write pointer steps by 2
     - each word once and in order
   * - FIFO
     - read pointer held on a pop with a push
     - each word once and in order
   * - ingest
     - count steps by 2
     - counted once
   * - ingest
     - every stream counts every beat
     - counted once
   * - ingest
     - ``s_axis_sample_tready`` ignores ``init_busy``
     - held off
   * - ingest
     - ``s_axis_sample_tready`` high during reset
     - held off
   * - ingest
     - ``s_axis_sample_tready`` low behind every accepted beat
     - never refused
   * - ingest
     - tick count one ahead
     - address and tick count
   * - ingest
     - write address taken from count bits 7:1
     - address and tick count
   * - ingest
     - I and Q swapped
     - written once
   * - ingest
     - write lost when another beat is accepted
     - written once
   * - sample buffer
     - every tile written by every stream
     - read back
   * - sample buffer
     - read data registered one cycle early
     - read back
   * - scheduler
     - search held back while any link has a job in the FFT path
     - bounded waits (the search wait passed the bound of 8 cycles then in force at step 15)

A fault of the scheduler is also kept as a deliberate test bug that runs from the tree, so that
the wait bounds stay tight enough to catch a short delay. ``make formal-faults`` runs
``scripts/formal_faults.py``, which applies each deliberate test bug of its table to a copy of the
RTL in ``build/formal_faults/<name>/``, never to ``rtl/``, runs the named proof task on that copy
and passes only if the proof fails. A proof that passes, ends undecided or cannot run on the faulty
copy fails the target, and so does a fault whose text no longer matches the RTL.

.. list-table:: Deliberate test bugs of ``make formal-faults``
   :header-rows: 1

   * - Name
     - Fault
     - Proof
     - Result
   * - ``sched_grant_delay``
     - link 0 is a data candidate only after its head has been ready and its FFT path free for
       two cycles, which delays its grants by two cycles
     - ``sched/sched.sby``, task ``prove``
     - the proof fails on the FFT wait bound of 6 cycles, 50 s

The same faulty copy passed the proof of depth 18 against the harness's earlier bounds of 9 and 8
cycles (91 s), since a wait of 6 cycles plus the delay of 2 stays within 9. That is why the
harness now asserts the reachable waits.

Mutant equivalence proofs
-------------------------

A mutant that every test lets through is either a gap in the tests or a fault that no legal input
can see. For the second kind we prove the mutant equal to the original RTL. ``make
mutant-proofs`` runs the proofs listed in dv/mutants/proofs.tsv, and ``MUTANT_PROOF=M040`` picks
one. They are not part of ``make formal`` or CI, and ``make mutants`` runs a row's proof when its
test lets the row through.

scripts/mutant_proof.py takes the row's file, line, old and new text from the mutant table at run
time and applies the fault to a copy of ``rtl/``, so the proof always follows the table. Yosys then
reads each copy with ``read_slang`` and ``SYNTHESIS`` defined, flattens the proof's module, turns
every array into flops and every asynchronous reset into its synchronous equivalent, and takes an
x as 0. Every flop is cut into an input (its present value) and an output (its next value). The
generated miter gives both copies the same inputs and, for every flop they share, the same
present value, and it asserts that the copies agree on every output and on the next value of
every shared flop. Two copies that start in the same state therefore stay in the same state and
never differ at a port. Because the copies share their logic, Yosys merges it, and the solver
only sees the logic that the fault changed. Flop bits that reach no output are left out of the
comparison. These are the padding bits that the front end adds to an unpacked array up to a power
of two, which M066's write past the mantissa delay lands in.

The flops the fault changes are listed as private in the proof's ``proof.cfg``, and each copy
gets its own present value for them. The proof's ``rule.svh`` states how the two copies' values
relate, as an assumption on the present values and an assertion on the next values, together
with the input rule that keeps the difference out of sight. Where the argument needs the state of
a shared flop, such as the position of a beat in a valid pipe, the rule ties it to a counter of
its own in the same way. Where the rule can be shown on the unit that drives it, the folder holds
a second proof of the original RTL that does so, which the row's proof also runs.

.. list-table:: Mutant proofs
   :header-rows: 1

   * - Row
     - Module, build
     - Input rule assumed
     - Checker asserting the rule in simulation
     - Engine, time of the single build's proof and in total
   * - M006
     - ``blx_sample_buf``, 10 clients
     - none
     -
     - k-induction depth 2 (smtbmc yices), 820 s, 1,136 s
   * - M019
     - ``blx_tracking``, both builds
     - none
     -
     - k-induction depth 2 (smtbmc yices), 177 s, 256 s
   * - M040
     - ``blx_tracking``, both builds
     - the first CPE of every link after reset whose job was not lost is a first-of-hop CPE
       (tracking section, Common-phase loop and Lost jobs), and no valid input during reset
     - ``a_first_cpe_of_hop`` (see below)
     - k-induction depth 2 (smtbmc yices), 31 s, 97 s for both builds
   * - M050
     - ``blx_acq_metric`` as the engine instances it, both builds
     - no sample enters the correlators after reset before ``in_clear`` has been high, and no
       sample during reset
     - none (see below), proved on ``blx_acq_engine`` in both builds
     - k-induction depth 2 (smtbmc yices), and PDR for the engine, 44 s, 61 s
   * - M054
     - ``blx_eq_prep``, both builds
     - exponent beats at least 32 cycles apart, none during reset or the context clear
       (equalizer section, Input order and output timing)
     - ``a_exp_spacing``, ``a_quiet_in_clear``
     - PDR (abc pdr), 220 s, 287 s
   * - M066
     - ``blx_eq_track``, both builds
     - none
     -
     - k-induction depth 2 (smtbmc yices), 267 s, 454 s
   * - M122
     - ``blx_cordic_vec`` with ``IN_W`` of 16, 18 and 24, 14 stages as in every instance
     - none
     -
     - k-induction depth 2 (smtbmc yices), 5 s, 8 s
   * - M096
     - ``blx_regfile``, both builds
     - none, and ``regs_hop_cmd`` is compared only while ``regs_hop_cmd_valid`` is high
       (register map, Commands)
     -
     - k-induction depth 2 (smtbmc yices), 157 s, 226 s

The proof time is that of SymbiYosys, most of which goes into preparing the model of the two
flat copies, and the total adds the flattening and cutting. Both were measured for the single
build alone, on the shared machine at a load average of about 50 on eight cores. A proof of both
builds takes about twice as long, and M050's time includes the engine proof of both builds. The
M054 miter did not finish with smtbmc and yices in 10 minutes, so it runs on PDR.

On the RTL with the stages cut for margin (commit 853eb80), ``make mutant-proofs
MUTANT_PROOF=M040,M019,M096`` passed M019 and M096 and failed M040, and M122 passed on its own.
M006, M050, M054 and M066 were not run again.

M040 failed at its rule's assertion that a link's reference bit agrees once the link has had a
CPE, on this RTL and on the RTL before the stages were cut (commit 0a9c44b). The counterexample
is a link that has had no CPE since reset and whose job is marked lost (``job_lost``), with the
two copies' reference bits different, as they are from reset. The job's CPE arrives with ``first_of_hop``
set, as the rule demands, but a lost job's CPE leaves the bit as it was (tracking section, Lost
jobs), so the copies still differ after the rule has counted the link as done. This is a legal
input, since the FFT feed can lose a link's first job after reset. The mutant still cannot be
seen, because the lost first job hands the hop start to the link's next job, which goes to the
FFT with ``first_of_hop`` set, and the equalizer copies that flag into its CPE. A link has one
job in the FFT path at a time, so no other CPE of the link comes in between, and that CPE writes
the bit without reading it.

The rule was written before lost jobs were handled, and it now counts a link only after a CPE
whose job was not lost, read from the original's ``job_lost``, which both copies share. It
assumes that this CPE is first of hop and leaves the CPEs of lost jobs free. With this rule
``make mutant-proofs MUTANT_PROOF=M040`` passed in both builds on commit 68f9bc2, in 62 s of
proof and 97 s in all at a load average of about 8.

The tracking checker asserts the rule in simulation. ``a_first_cpe_of_hop`` requires every CPE
of a link up to its first CPE of a job that was not lost to be first of hop, so it also covers the
CPE after a lost first job, which is first of hop only because tracking marks the next job so and
the equalizer passes the flag on. top_lost_counts loses a link's first job after reset. On a copy
of the tree where tracking no longer marked the job after a lost first job as first of hop, the
assertion fired on link 27 in top_lost_counts, and the tracking unit test and top_lost_symbols and
top_lost_symbols_div failed on their own checks. The rule is asserted, not proved, on the side
that drives tracking.

Row M072 left the mutant table when the demapper's stage-2 sums were split in two parts and its
line was rewritten, and its partial proof left with it. The same fault on the new sign select is
row M112 (verification plan, Mutants).

Every pass was checked against a proof that must fail. Without the first-of-hop assumption the
M040 miter fails at its assertion on ``cpe_reference``, in the base case and the induction step.
The killed row M049 (``lag_valid_p1`` reset to 1) fails the M050 miter on ``lag_index_p2``, and the killed row M055
(an ``&`` made ``|`` in the burst unit) fails the M054 miter on ``past_carried_j2`` of the
burst unit. The killed row M108 fails the M122 miter in 2 s.

M096 gives ``regs_hop_cmd`` a reset value of all ones. The arguments load on every write cycle
(``wr_valid``), and ``regs_hop_cmd_valid`` rises only for a write that is also taken
(``wr_ok``), so both copies load the same arguments in the edge that raises the valid. Before
the first command the copies differ, also at the port. The rule keeps a flag that reset sets and
a command pulse clears. It assumes the two copies' present arguments equal while the flag is
clear and the present valid only while it is clear, and asserts both on the next values. The
port ``regs_hop_cmd`` is left out of the generated comparison and compared in the rule only
while ``regs_hop_cmd_valid`` is high, which is how the register map defines the command. The
front end keeps one flop per field of the command, so the private flops are the six fields.
The times in the table were measured at a load average of about 18. Both builds took 319 s of
proof and 479 s in total.

Both M096 checks that must fail did fail in the single build. With the output compared in every
cycle the miter fails at once on the port in the base case, because the reset values differ. A
copy whose seed field loads the inverted seed fails on the next value of the arguments. Each
took about 170 s, most of it the model preparation, at a load average of about 19.

M050's rule is not stated by the acquisition section. The engine holds ``in_clear`` high in every
idle cycle and is idle after reset, which ``formal/mutants/M050/engine_rule.sby`` proves with the
assertion bound into the metric, but the metric checker's ``a_counters_cleared`` accepts a
correlator output in the very cycle of the clear. In that cycle the two copies differ in the
first-pass energy, so the checker would not catch an engine that broke the rule. M064 has no
proof (dv/mutants/waivers.tsv gives its argument).

Simulation counterparts
-----------------------

Every proved property is also a concurrent SVA assertion in the bound checker of its unit, so it
runs in every simulation that contains the unit, unit tests and top-level tests alike. Where a
harness watches one word or one stream that the solver picks, the checker keeps a model of all of
them instead: a queue of the words in each FIFO, a count of accepted beats for every stream, and a
copy of all 32 tiles of the sample buffer. The scheduler checker builds its own view of each link
from the ports alone (events, grants, completions, search results and credits), as the harness
does, next to the older assertions on the scheduler's internal run and candidate state. Its wait
bounds are those of the scheduler specification for the full build, not the harness's small
sizes, and a data wait counts only the cycles in which the output FIFO has room for a 16-QAM job,
as in the harness.

The checkers' assertions are disabled while ``rst_n`` is low, except ``a_no_ready_in_reset``,
which checks the reset cycles themselves.

.. list-table:: Concurrent SVA of each property
   :header-rows: 1

   * - Property
     - Checker
     - Assertions
   * - FIFO occupancy
     - ``blx_sync_fifo_checker``
     - ``a_count_step``, ``a_count_bound``
   * - FIFO full
     - ``blx_sync_fifo_checker``
     - ``a_no_push_when_full``, ``a_ready_unless_full``
   * - FIFO empty
     - ``blx_sync_fifo_checker``
     - ``a_no_pop_when_empty``, ``a_valid_unless_empty``
   * - FIFO each word once and in order
     - ``blx_sync_fifo_checker``
     - ``a_word_in_order``
   * - FIFO held head
     - ``blx_sync_fifo_checker``
     - ``a_head_held``
   * - ingest held off
     - ``blx_ingest_checker``
     - ``a_no_ready_in_reset``, ``a_no_ready_in_init``
   * - ingest never refused
     - ``blx_ingest_checker``
     - ``a_ready_outside_init``
   * - ingest counted once
     - ``blx_ingest_checker``
     - ``a_counted_once`` (one per stream)
   * - ingest written once
     - ``blx_ingest_checker``
     - ``a_accept_to_write``, ``a_write_has_beat``, ``a_write_data``, ``a_tick_with_write``
   * - ingest address and tick count
     - ``blx_ingest_checker``
     - ``a_tick_matches_write``, ``a_count_ahead``
   * - sample buffer read back
     - ``blx_sample_buf_checker``
     - ``a_read_back`` (one per client)
   * - sample buffer readers off the word being written (assumed by the proof)
     - ``blx_sample_buf_checker``
     - ``a_no_read_of_written_word`` (one per client)
   * - scheduler per-link order and no duplication
     - ``blx_scheduler_checker``
     - ``a_port_job_oldest``, ``a_port_drop_oldest``, ``a_port_job_or_drop``, ``a_pop_in_order``,
       ``a_run_no_loss``
   * - scheduler bounded waits
     - ``blx_scheduler_checker``
     - ``a_port_fft_wait``, ``a_port_search_wait``, ``a_fft_wait_bound``,
       ``a_search_wait_bound``
   * - scheduler tile ownership
     - ``blx_scheduler_checker``
     - ``a_port_one_owner``, ``a_tiles_one_owner``
   * - scheduler reserved beats
     - ``blx_scheduler_checker``
     - ``a_port_reserved_bound``, ``a_credits_bounded``

Each assertion added for a proved property was shown to fail on a copy of the RTL with one fault,
run against the unit test on seed 1. The table names the added assertion that failed. The unit
tests' own models fail on these faults too, but the assertions also run at the top level. None of
the scheduler's assertions on internal state flagged the two wait faults, because the scheduler
itself does not count those cycles as waiting.

.. list-table:: Faults that the simulation assertions catch
   :header-rows: 1

   * - Block
     - Fault
     - Assertion that failed
   * - FIFO
     - ``out_data`` read at the write pointer
     - ``a_word_in_order``
   * - FIFO
     - ``in_ready`` low one word early
     - ``a_ready_unless_full``
   * - FIFO
     - ``out_valid`` low while one word is held
     - ``a_valid_unless_empty``
   * - ingest
     - ``s_axis_sample_tready`` high during reset
     - ``a_no_ready_in_reset``
   * - ingest
     - ``s_axis_sample_tready`` low behind every accepted beat
     - ``a_ready_outside_init``
   * - ingest
     - every stream counts every beat
     - ``a_counted_once``
   * - ingest
     - I and Q swapped
     - ``a_write_data``
   * - ingest
     - write on every offered beat, accepted or not
     - ``a_write_has_beat``
   * - sample buffer
     - every tile written by every stream
     - ``a_read_back``
   * - sample buffer
     - read data registered one cycle early
     - ``a_read_back``
   * - scheduler
     - job descriptor held valid while the FFT is not ready
     - ``a_port_job_oldest``
   * - scheduler
     - dropped symbol raised again while ``sched_demap_drop_ready`` stays high
     - ``a_port_drop_oldest``
   * - scheduler
     - a readable window granted as a dropped symbol as well as a job
     - ``a_port_job_or_drop``
   * - scheduler
     - admission without a credit check
     - ``a_port_reserved_bound``
   * - scheduler
     - search a candidate while its link has a job in the FFT path
     - ``a_port_one_owner``
   * - scheduler
     - admission held back until 32 credits spare
     - ``a_port_fft_wait``
   * - scheduler
     - search held back while any link has a job in the FFT path
     - ``a_port_search_wait``
