Coverage
========

We measure line and branch coverage of the RTL with Verilator 5.052, because the simulator that
runs ``make test`` counts neither. Verilator builds the same testbenches as the regression: every
``dv/unit/<name>/tb.f`` with its top ``tb_<name>`` and the first seed of its ``seeds`` file, and
every line of ``dv/top/tests.txt`` with its seed and plusargs. Each distinct file list is built
once, and all the lines that name it run on that one model. ``verilator_coverage`` merges the
data of all runs and gives the figures. The target is 90 % of the RTL's lines and 90 % of its
branches, as ``verilator_coverage`` counts them, and the test plan's cover points must all be hit.

Running it
----------

``make coverage`` builds and runs everything through the rules of ``cov/coverage.mk`` with
``JOBS`` job slots, which the C++ compiles of every model and the runs share. A model is
verilated again only when its command or one of the sources in its Verilator dependency file
changed. Then ``scripts/coverage.py`` merges the runs and prints the two figures, the cover points
and the verdict. The step fails when a figure is under the target, when a cover point was not
hit, when a run left no coverage data or fails under Verilator, and when a line of the exclusion
list cannot be read. A failing run is excused only when it stands in ``dv/known_failures.txt`` or
``dv/known_failures_verilator.txt`` and every %Error line of its log holds one of the failure
messages that its line names.
``COV_TESTS="top_random_4 hop_seq"`` runs a few tests alone for a quick look, and such a partial
run always fails.

.. list-table:: Files in ``build/cov``
   :header-rows: 1

   * - file
     - contents
   * - ``summary.txt``
     - the figures, cover points and verdict as printed
   * - ``merged.dat``
     - the data of every run, merged by ``verilator_coverage --write``
   * - ``annotated/``
     - every measured RTL file with the count of each point, where ``%00`` marks a point no run
       reached (``verilator_coverage --annotate``)
   * - ``bin/<model>.log``
     - the Verilator and C++ build log of one model
   * - ``run/<test>/sim.log``
     - the log of one run, beside its ``coverage.dat``

A run raises Verilator's error limit, so a test that fails under Verilator still completes and
gives its coverage. A test that passes in the simulator and fails here is a finding against one of
the two tools.

What is counted
---------------

``--coverage-line`` gives two kinds of point. A line point is a basic block of procedural code and
names the source lines it spans. A branch point is one arm of an ``if``, ``case`` or ``?:``. The
figures are those of ``verilator_coverage``'s own summary over the merged data. It adds up the
points of one module over its instances, in either build and in any run, but it keeps the points
of each parameter set of a module apart. The 32 link contexts of one module, for example, need not
each reach a line, while a module built with two widths must reach a line in each.

For that reason no RTL module takes its index as a parameter. The hop sequencer's link block gets
its link number as a constant input (``link_index``), so that its 32 instances are one module.
Before, each link was a parameter set of its own and each missed a few per-link arms, which left
the branch figure at 89.1 %. The modules that Verilator still builds in several parameter sets
differ in their widths or structure, and each set is real hardware:

.. list-table::
   :header-rows: 1

   * - module
     - parameter sets in a build
     - parameters
   * - ``blx_fft_bf_stage``
     - 5
     - input width, delay-line depth, rotation
   * - ``blx_nr_recip``
     - 3
     - input width
   * - ``blx_fft_twiddle``
     - 2
     - input width, growth, eighth-turn table
   * - ``blx_rr_arbiter``
     - 2
     - number of requesters
   * - ``blx_cordic_vec``
     - 2
     - widths

Verilator has some limits that the figures inherit:

* Continuous assignments and instances carry no line point, although a ``?:`` in an assignment
  gives two branch points. Packages and modules that only connect instances (``blx_ofdm_rx``,
  ``blx_fft``, ``blx_fft_core``, ``blx_chan_est``, ``blx_equalizer``) therefore have no points.
* Code that no build elaborates (an untaken ``generate`` branch, an ``ifdef`` that no file list
  defines) has no point at all, so it is neither hit nor missed.
* An ``if`` or ``case`` arm that ends in a ``return`` inside a function keeps its point, but
  Verilator never increments it. A saturating function such as ``saturate_gain`` in
  ``blx_gain_derotate`` reads zero on its clipping arms however often it clips. These arms count
  as misses.
* Toggle, expression and FSM coverage are not measured.

Only the RTL is instrumented. The script gives Verilator a configuration file that turns coverage
off in ``dv/`` and in the excluded files. The covergroups of ``dv/tb/blx_coverage.svh`` are still
counted by ``--coverage-user``, and the script adds up their bins from ``merged.dat``.

Results
-------

We ran ``make coverage JOBS=3`` whole on commit d0c019e, on six cores of the shared eight-core
machine, and it took 11,888 s of wall time (20:40 to 23:58 UTC). All 174 runs started (144
top-level lines and 30 unit tests, with the 15 tests of cov/exclusions.txt left out), and 173 left
coverage data. top_hopset_spread_div reached the 2,400 s limit of a run and left none.

.. list-table:: ``make coverage`` on commit d0c019e
   :header-rows: 1

   * - measure
     - target
     - result
   * - lines, ``verilator_coverage``'s own summary
     - 90 %
     - 95.3 % (5,030 of 5,280), met
   * - branches, the same summary
     - 90 %
     - 94.8 % (7,677 of 8,100), met
   * - cover points of the test plan
     - all hit
     - all 80 hit, met
   * - runs that fail under Verilator and are not excused
     - none
     - 31 (one of them a time-out), so the step fails

Note that the summary also counts Verilator's own ``verilated_std.sv``, whose points the
configuration does not turn off (20 of 52 lines and 3 of 24 branches hit). Without them the RTL
reaches 5,010 of 5,228 lines (95.8 %) and 7,674 of 8,076 branches (95.0 %). The unreached points
lie mostly in ``blx_fft_bfp.sv`` (24 annotated lines with a ``%00`` point), ``blx_trk_carry_save.sv``
(14) and ``blx_acq_engine.sv`` (13), with six or fewer in each of nine other files. The rarest
cover points were the shadow write within 40 samples of the apply point (hit once) and the cold
restart one cycle before the apply strobe (hit once).

The figures meet the target, but ``make coverage`` fails, because 30 runs fail under Verilator's
draws and one reaches the time limit, and none of them is listed in dv/known_failures.txt or
dv/known_failures_verilator.txt. Four listed lines failed as their lines state
(top_acq_multipath, top_acq_multipath_div, top_erase_tone_fade, top_hopset_interferer_div), and
the two lines of the Verilator list, top_pilot_null_div and top_erase_burst, passed. Every one of
the 31 passed in the simulator in the CI run of the same commit. Why they fail under Verilator
has not been examined, so none of them has been added to the Verilator list, which would let
``make coverage`` pass over what may be faults of the design.

.. list-table:: Runs that fail under Verilator and are not listed
   :header-rows: 1

   * - runs
     - message
   * - top_load, top_load_div, top_load_track, top_load_quality, top_load_quality_div,
       top_load_quality_set, top_erase_load, top_erase_load_div, top_track_erase_load, top_stall,
       top_random_1 to top_random_4, top_random_div_1 to top_random_div_4,
       top_random_quality_1, top_random_quality_div_1, and the four top_hopset_stall lines
     - 1 to 290 scheduler waits over the scheduler section's bounds, all of them FFT waits
       (for example 1,321 cycles against 1,064 in top_load_quality and 10,400 against 1,096 in
       top_random_quality_div_1). The scheduler checker's own FFT wait assertion, which is
       compiled into both models, raised no error in any of these runs. The port check was added
       after the run that cov/run_times.txt was written from, so it had not run under
       Verilator before.
   * - top_hopset_spread
     - packets of link 8, hop 12664, symbols 11 to 13, left before their symbol closed
   * - top_overflow
     - link 24 was overfed but dropped nothing
   * - top_reset_glitch_div
     - SAMPLE_COUNT reads 821 after the pulse and 821 before, while an LLR beat waited
   * - hop_gather (unit)
     - 22,714 assertion failures of ``blx_hop_gather_checker.sv`` (six assertions, most of
       them at lines 51 and 59) and 20 errors of the bench
   * - fft (unit)
     - CP beats 16 to 18 of link 15, antenna 1, in the two-antenna build, flagged lost where the
       model has them kept
   * - top_hopset_spread_div
     - none, stopped at the 2,400 s limit of a run before its end
   * - env_selftest (unit)
     - the derotator check on seed 1, (-975, -2048) against (-984.1, -2724.0), with the
       output rail at -2048

On the RTL of release 1.1, ``make coverage`` in the CI script on a clean clone (five job slots
of eight cores) gave, by ``verilator_coverage``'s own summary, 93.9 % of the lines (2,995 of
3,189) and 94.6 % of the branches (4,833 of 5,108), over all 90 runs, with 15 tests left out
(cov/exclusions.txt gives each reason), and every cover point of the test plan hit. It took
3,340 s of wall time in the final run. Five lines failed under Verilator's draws, each listed in
dv/known_failures.txt: top_acq_multipath and top_acq_multipath_div (hops at +16 and +17 past the
search span), top_erase_tone_fade, top_pilot_null_div and top_erase_burst.

Before LLR erasure and the multipath search were merged, ``make coverage`` with ``JOBS=4`` on the
shared machine gave 93.0 % of the lines (2,690 of 2,891) and 94.3 % of the branches (4,302 of
4,560), over 72 of the 73 runs, with 9 tests left out. These counts are larger than the source lines and arms
that the earlier script counted (97.3 % of 1,536 lines and 97.3 % of 1,276 arms), because
``verilator_coverage`` counts points rather than source lines, and those of each parameter set
apart. The missing run is top_acq_8db, which reached the 1,200 s limit of a run at the load of the
machine then and left no data. Three other single-build lines were repeated after the run on the
same model, because their model was being rebuilt while they started, and gave the same figures.

Two findings came out of that run, and both were the testbench's. top_random_1 failed under
Verilator, where link 8's EVENT_COUNT showed one late retune and the RF model two. The RF model
counts a sample up to the cycle of the request's handshake, while the block sees a sample through
its tick about three cycles later, so a retune whose 40th sample comes within those cycles is
late to one and not to the other. The regression now requires in EVENT_COUNT every retune that
clearly waited 40 samples and prints the borderline ones as undecided. Landing bins were empty
because a cold restart before an apply point was counted against the previous hop's strobe and
because the test read STATUS between reaching its position and writing. Landings are now counted
against the nearer strobe, and half of the near landings are aimed at -9 to +3 cycles from it.
With these changes the eight random lines pass under Verilator and every landing bin is hit
(199, 15, 3, 10, 71 and 130 cold restarts from earlier to later).

The cover points of the test plan are the covergroup bins (every data symbol index in both
modulations, the offsets, the slot lengths, the late apply point, a retune accepted late and at
once, a shadow write within 40 samples of the apply point, and where settings writes and cold
restarts of the random regression land against the apply strobe) and two counters that the
top-level testbench prints rather than covergroup bins: LLR TREADY low inside a packet, and a
register access in the first ready cycle of the reset test. The shadow write near the apply point
is hit once over all runs.

The random regression draws each action and landing from a roll of its own and makes the choice
in ``post_randomize`` (see the Stimulus section of the verification plan). Written as a
constraint of the form ``x == (roll < pct ? a : b)``, the same draws kept the plan's shares in the
simulator, but under Verilator no settings write or cold restart landed within 8 cycles of an
apply point.

Exclusions
----------

``cov/exclusions.txt`` holds every exclusion with its reason, and the script refuses an entry
without one. A ``file`` entry becomes a ``coverage_off`` line of the Verilator configuration, and
a ``test`` entry leaves a test out. Exclusions inside an RTL file can also be written there as
``/* verilator coverage_off */`` and ``/* verilator coverage_on */`` comments, with the reason on
the same line. None is used at present. A ``cover <group> <point>`` entry names a cover point that
is known not to be hit. The run then marks it as a known miss instead of failing, says when it is
hit after all, and fails if the point does not exist. No cover point is listed so at present.

.. list-table::
   :header-rows: 1

   * - excluded
     - reason
   * - ``rtl/*/*_checker.sv``, ``rtl/*/*_bind.sv``
     - bound checkers and their binds are verification code and are never synthesized
   * - ``rtl/common/models/*.sv``
     - simulation models of the ASAP7 RAM macros, which stand in for hard macros
   * - the six generated tables (``blx_cordic_table.svh``, ``blx_sine_table.svh``,
       ``blx_fft_twiddle.svh``, ``blx_sync_table_pkg.sv``, ``blx_track_table_pkg.sv``,
       ``blx_eq_tables_pkg.sv``)
     - constant tables generated by ``scripts/gen_*.py``, with values and no statements
   * - the ``ref_model`` unit test
     - it tests the reference model alone and compiles no RTL, so it would add a C++ build of
       the whole model and no coverage
   * - the eight top-level lines that start from a random initial state (``top_e2e_init_1`` to
       ``top_reset_div_init_2``)
     - the random start is the simulator's own option, so Verilator would run them as further
       seeds of ``top_e2e`` and ``top_reset``, and they are left out to keep the run short
   * - the three erasure tone lines (``top_erase_tone``, ``top_erase_tone_qam``,
       ``top_erase_tone_div``)
     - 40 hops twice each, over 1,200 s each under Verilator, and their paths run in
       ``top_erase_tone_fade``, the pilot-tone, clean-link, burst, enable and load lines and the
       equalizer and decision unit tests
   * - the later link ranges of the latency sweep (``top_latency_middle``,
       ``top_latency_upper``, ``top_latency_div_upper``)
     - the links are one module under Verilator, and in the full run with Yices these three hit no
       line, branch or cover bin that the other runs missed, at 400 to 520 CPU seconds each

No other test is left out. Every unit testbench and both top-level file lists compile in Verilator
with ``-Wno-lint -Wno-style -Wno-SYMRSVDWORD -Wno-ZERODLY``. Lint is the job of ``make lint``, and
the other two warnings come from testbench code (a class member named ``reference``, and a delay
whose value is only known at run time).

Run time
--------

``cov/coverage.mk`` verilates every model and has make compile it with Verilator's generated
makefile, so the C++ files of all models and the runs share the ``JOBS`` slots. The top-level
models split their long functions (``--output-split-cfuncs 2000``) and files, and the unit models
wait for them, so that the two top-level models get the spare slots and their long runs start
first. The runs start longest first, by the Verilator run times in ``cov/run_times.txt`` where that
table exists, and otherwise in the order that ``make test`` takes from ``scripts/run_times.txt``.
``make coverage-times`` writes the table from the ``seconds`` files that the runs of the last full
``make coverage`` left in the build folder. The simulator's order serves poorly, because the two
tools' times of a line are far from proportional, and the erasure lines, which its table does not
list, take the first slots. The committed cov/run_times.txt (commit b97bb7a) was written by
``make coverage-times`` from the coverage runs of a full CI run when CI still ran coverage, so the
lines added since then are missing from it and start first. The top-level models are compiled at
``-O1``, which took a quarter of the CPU time of Verilator's ``-Os`` and simulated just as fast,
with their run-once code at ``-O0``. The unit models are not optimized, because their runs are
short. The objects of a model (about 200 MB) are deleted once it links.

Built alone, the single-build top-level model compiled in 447 s of wall time with 4 jobs and
615 CPU seconds, and again in 177 s with 3 jobs once the machine was less loaded. With the
release's options the same model had taken 677 s with 2 jobs on that machine, and about 30
minutes in the release's CI run, where Verilator's own build compiled one file at a time. The
machine was shared with other work throughout, with a load average of 12 to 40 on its eight
cores, so these wall times are long by a factor of two or more. In ``make coverage`` with
``JOBS=4`` both top-level models were verilated and compiled 10 minutes after the start. The three
single-build latency sweeps then took 406 to 422 CPU seconds each (11 minutes of wall time), and
the random lines spent most of their 4 to 10 minutes in Verilator's constraint solver.

Verilator hands every ``randomize()`` to an SMT solver, which it starts as a process of its own
beside the run, and it asks several queries for each draw, because it spreads the solutions by
fixing random bits and by enumerating samples. With Z3, Verilator's default, the solver had three
quarters of the CPU time of a random line and a tenth of a latency sweep's. Yices answers the same
queries much faster, and a log of Z3's session replayed into both gave the same sat or unsat
answer to every query. ``COV_SOLVER='yices-smt2 --incremental'`` runs the models with it (the run
rule hands ``COV_SOLVER`` to Verilator as ``VERILATOR_SOLVER``). The runs still use Z3. In the
full run with Yices, none of the 297 cold restarts of the random lines landed before an apply
point, and the landing bins ``cold_x_earlier``, ``cold_x_cycle_before`` and ``cold_x_apply_cycle``
stayed empty, but a run with Z3 on the same testbench left them empty too. The cause was the
testbench's landing measure described above, and a full run with Yices has not been made since
it was mended. In that run top_smooth_cold also failed, because the cold search of the real hop
left 1,510 Hz where the stimulus it had picked by the model's search left 1,909 Hz, outside the
1.7 to 2.5 kHz the line needs, so a change of solver also changes which lines see such draws. Neither solver's draws are those of the simulator in
``make test``.

Without the solver's share, the model itself has most of the CPU time of every long line. In
top_latency_upper and top_acq_8db (``perf record`` on the coverage model) about 70 % of the
model's samples fell in the RTL's evaluation, 6 to 9 % in the testbench classes, about 5 % in
Verilator's run-time library, and the reference model had under 1 %. The latency sweeps and
top_acq_8db are long because they simulate millions of cycles of the whole receiver.

The verification plan gives the figures under Run time of CI.
