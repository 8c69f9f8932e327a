Coverage
========

We measure line and branch coverage of the RTL with Verilator 5.052, because the simulator that
runs ``make test`` counts neither. Verilator builds the same testbenches as the regression: every
``dv/unit/<name>/tb.f`` with its top ``tb_<name>`` and the first seed of its ``seeds`` file, and
every line of ``dv/top/tests.txt`` with its seed and plusargs. Each distinct file list is compiled
once, and all the lines that name it run on that one binary. The coverage data of all runs is
merged with ``verilator_coverage`` and reduced to the RTL under ``rtl/``, less the exclusions
below. The target is 90 % of the RTL's lines and 90 % of its branches, and the test plan's cover
points must all be hit.

Running it
----------

``make coverage`` runs ``scripts/coverage.py``, which writes a makefile for the builds and runs
into ``build/cov`` and runs it with ``JOBS`` jobs, so C++ compiles and simulations share one job
limit. A binary is rebuilt only when one of its sources or its options changed. The command
prints the status of every run, the figures per unit and in total, the cover points and the
verdict. It exits non-zero when a figure is under the target, a cover point was not hit, a run
left no coverage data, or an RTL file was compiled by no run.

.. list-table:: Files in ``build/cov``
   :header-rows: 1

   * - file
     - contents
   * - ``summary.txt``
     - the figures, cover points and verdict as printed
   * - ``annotated/``
     - every measured RTL file with the count of each point (``verilator_coverage --annotate``)
   * - ``missed.txt``
     - every line and branch arm that no run reached
   * - ``uncountable.txt``
     - the arms that Verilator cannot count (see below)
   * - ``rtl.info``
     - the RTL points in lcov format, for ``genhtml``
   * - ``run/<test>/sim.log``
     - the log of one run, beside its ``coverage.dat``

``python3 scripts/coverage.py --tests fft,top_e2e`` runs a few tests alone, and
``--report-only`` reports the runs already in ``build/cov`` again, for example after an
exclusion was edited.

A test that fails under Verilator still gives its coverage, because the runs raise Verilator's
error limit and every run completes. The report lists such a test with its first error. A
test that passes in the simulator and fails here is a finding against one of the two tools.

What is counted
---------------

``--coverage-line`` gives two kinds of point. A line point is a basic block of procedural code
and names the source lines it spans. A branch point is one arm of an ``if``, ``case`` or ``?:``.
We count source lines (a line is hit when a block that contains it ran) and branch arms. A point
is hit when any instance of its module reached it in any run, in either build, so a unit test
and the top-level tests add up. The 32 link contexts of one module, for example, need not each
reach a line.

Verilator has some limits that the figures inherit:

* Continuous assignments and instances carry no line point, although a ``?:`` in an assignment
  gives two branch points. Packages and modules that only connect instances (``blx_ofdm_rx``,
  ``blx_fft``, ``blx_fft_core``, ``blx_chan_est``, ``blx_equalizer``) therefore have no figure
  of their own.
* Code that no build elaborates (an untaken ``generate`` branch, an ``ifdef`` that no file list
  defines) has no point at all, so it is neither hit nor missed.
* An ``if`` or ``case`` arm that ends in a ``return`` inside a function keeps its point, but
  Verilator never increments it. A saturating function such as ``saturate_gain`` in
  ``blx_gain_derotate`` reads zero on its clipping arms however often it clips. The script finds
  these arms in the generated C++, where the counter is declared and never incremented, checks
  that the arm's source holds a ``return``, and leaves them out of both the hit and the total
  counts. There are 52 of them, listed in ``uncountable.txt``.
* Toggle, expression and FSM coverage are not measured.

Only the RTL is instrumented. The script gives Verilator a configuration file that turns line
coverage off in ``dv/`` and in the excluded files. The covergroups of ``dv/tb/blx_coverage.svh``
and the ``cover property`` statements of the checkers are still counted by ``--coverage-user``.

Results
-------

Measured by ``make coverage`` on all 46 runs (23 unit tests and the 23 lines of
``dv/top/tests.txt``). Every run passed under Verilator.

.. list-table:: Line and branch coverage of the RTL
   :header-rows: 1

   * - unit
     - lines hit
     - line coverage
     - branch arms hit
     - branch coverage
   * - acq
     - 88 of 89
     - 98.9 %
     - 114 of 114
     - 100.0 %
   * - common
     - 57 of 57
     - 100.0 %
     - 62 of 62
     - 100.0 %
   * - eq
     - 203 of 205
     - 99.0 %
     - 302 of 307
     - 98.4 %
   * - fft
     - 159 of 159
     - 100.0 %
     - 144 of 144
     - 100.0 %
   * - hop
     - 154 of 156
     - 98.7 %
     - 108 of 112
     - 96.4 %
   * - ingest
     - 16 of 16
     - 100.0 %
     - 20 of 20
     - 100.0 %
   * - out
     - 85 of 85
     - 100.0 %
     - 84 of 84
     - 100.0 %
   * - regs
     - 166 of 166
     - 100.0 %
     - 84 of 84
     - 100.0 %
   * - sched
     - 130 of 135
     - 96.3 %
     - 75 of 78
     - 96.2 %
   * - track
     - 100 of 100
     - 100.0 %
     - 111 of 116
     - 95.7 %
   * - total
     - 1,158 of 1,168
     - 99.1 %
     - 1,104 of 1,121
     - 98.5 %

Both totals meet the 90 % target. The misses that point at untested behavior are these:

* The scheduler's age matrix never sees two links inserted in the same cycle, so the tie order
  and its rotating pointer are not exercised.
* No hop reaches its latest apply point without a search outcome, so the forced apply of
  ``blx_hop_link`` (the hop ended as a miss at offset 0) is not exercised.
* The clamps of the carried CFO and of the loop frequency in ``blx_tracking``, and the negative
  clamp of the tick difference in ``blx_hop_seq``, are never reached.

The other misses are default arms, range guards and saturating counters, and a few arms in the
equalizer's capture and CPE stages and in the grant stage of tracking. ``missed.txt`` has the
full list.

The cover points of the test plan were all hit. The counts are summed over every run.

.. list-table:: Cover points of the test plan
   :header-rows: 1

   * - cover point
     - bins
     - fewest hits in a bin
   * - every data symbol index in both modulations (``symbol_by_mod``)
     - 28
     - 217
   * - offsets -16, negative, 0, positive, +16 (``cp_offset``)
     - 5
     - 61
   * - slot lengths 639, 640 and 641 (``cp_length``)
     - 3
     - 833
   * - apply point after position 639 (``cp_apply_late``)
     - 1
     - 1,867
   * - retune accepted late, and at once (``retune_cg``)
     - 2
     - 1
   * - shadow write within 40 samples of apply (``shadow_cg``)
     - 1
     - 1
   * - LLR TREADY low inside a packet (LLR monitor count)
     - 1
     - 41,625
   * - register access in the first ready cycle (reset test count)
     - 1
     - 2

The last two are counters that the testbench prints rather than covergroup bins, and the script
adds them up from the logs. Note that the late retune and the shadow write near the apply point
are each hit by one run only (``top_retune_late`` and ``top_shadow``).

Exclusions
----------

``cov/exclusions.txt`` holds every exclusion with its reason. The script refuses an entry without
one.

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
   * - arms that end in a ``return`` in a function (``uncountable``)
     - Verilator never increments their counters, as described above
   * - the ``ref_model`` unit test
     - it tests the reference model alone and compiles no RTL, so it would add a C++ build of
       the whole model and no coverage

No other test was left out. Every unit testbench and both top-level file lists compile in
Verilator with ``-Wno-lint -Wno-style -Wno-SYMRSVDWORD -Wno-ZERODLY``. Lint is the job of
``make lint``, and the other two warnings come from testbench code (a class member named
``reference``, and a delay whose value is only known at run time).

Run time
--------

The C++ of each top-level binary is grouped into 16 files and compiled at ``-O1``, which took a
quarter of the CPU time of Verilator's default ``-Os`` and simulated just as fast. The unit
binaries are compiled without optimization, because their runs are short (about a minute for
``hop_seq``, seconds for the others). Verilator's run-time library is compiled once and linked
into every binary, and the objects and precompiled headers of a binary (about 200 MB) are
deleted once it links.

On an 8-core machine ``make coverage`` took 423 s of wall time from a clean ``build/cov`` and
560 s while other jobs shared the machine, and about 2,250 CPU seconds. With every binary up to
date it took 330 s. The longest run, ``top_acq_8db``, takes 250 to 350 s by itself and starts as
soon as the single-antenna binary is linked, under 2 minutes in. A 2-core machine needs about
20 minutes for the whole target. The build folder holds about 250 MB afterwards.
