# Bellatrix-OFDM receiver baseband

Bellatrix-OFDM is the receiver baseband of a 32-channel frequency-hopping OFDM link for digital
wireless microphones, written in SystemVerilog for one 384 MHz clock. It takes 32 streams of
12-bit complex baseband at 1.536 MS/s interleaved on one AXI4-Stream, and returns 6-bit LLRs for
every link on another. Every link shares one FFT path and four acquisition engines. The single
build has 32 single-antenna links and the diversity build has 16 dual-antenna links, with the same
ports.

```
 samples ──> ingest ──> sample buffer (32 tiles of 128 x 24 bits)
               │ ticks        │            │
               v              v            v
            hop sequencer   acquisition  FFT feed (gain, derotation, CP removal)
            (timebase,      pool of 4      │
             retunes) ──>   engines        v
               │ events       ^          radix-2^2 SDF FFT, block exponent
               v              │            │ nulls, pilots, data bins
            scheduler ────────┴──grants──> channel estimation ──> combiner (diversity)
               ^  ^                        │ CPE                    │
               │  └──── tracking <─────────┘                        v
               │        (CFO, NCO, CP timing, CPE loop)           MMSE (Newton-Raphson)
               │                                                    │
               └──────── credits ───── output FIFO <── demapper <───┘ ──> LLRs

 register file (AXI4-Lite, shadow configuration, commands, statistics, interrupt)
```

## Integrating the block

The top module is `blx_ofdm_rx`, and its parameter `NUM_ANTENNAS` picks the build (1 for single,
2 for diversity). `rtl/build_single.f` and `rtl/build_diversity.f` list the sources of each build
in compile order, with the package first and one list per unit. Two macros change what is read:

| Macro | Effect |
|---|---|
| `BLX_USE_MACROS` | The RAM wrappers instance the ASAP7 register-file macros where the shared-blocks section of the specification says so. Without it every array is built in flops. |
| `SYNTHESIS` | Leaves out the bound checkers, which are verification code. |

The ports, packets, retune requests, registers, ordering rules, reset and limits are in
doc/interface.rst, and sw/blx_ofdm_rx_regs.h gives the register map to software.

## Documents

- doc/interface.rst and doc/registers.rst: what is seen at the ports and in the registers.
- doc/spec/: the datapath specification, one section per area, bit-exact where a reference model
  needs it (numerology, timebase, acquisition, tracking, FFT, equalizer, scheduler, output,
  statistics, shared blocks).
- doc/design_review.rst: the findings of the design reviews, their fixes and covering tests.
- doc/verification.rst and doc/coverage.rst: the test plan, its results and the coverage.
- doc/formal.rst and doc/synthesis.rst: the proofs and the synthesis and layout results.
- tools/README.rst: the tools, their versions and which one runs each step.

## Building and testing

The flow needs Verilator 5.052 with Z3 (which its randomize() asks in the coverage runs), slang,
Verible, SymbiYosys with Yices and Bitwuzla, Python 3, and
the simulator, synthesis tool, router and equivalence checker named in tools/README.rst. Layout
also needs OpenROAD-flow-scripts with its ASAP7 platform at `FLOW_HOME`. `make check-tools` says
which tool is missing.

The test command, which CI runs on a clean clone, is:

```
bash .ci/run
```

It runs `make lint` (Verilator -Wall and slang on both builds), `make test` (unit and top-level
tests in the simulator), `make elab` (the synthesis tool's check for latches, loops and bad
drivers on both builds), `make formal` (SymbiYosys), `make coverage` (Verilator line and branch
coverage over the same tests) and `make mutants`, and ends with a line `N passed, N failed`.
Coverage starts at once on five eighths of the cores, the tests and then the mutants run on the
rest, and lint, elaboration and the proofs run beside them. The script prints each step's time.

| Variable | Use |
|---|---|
| `TEST=<name>` | Runs one test: a unit test by its folder under dv/unit, or one line of dv/top/tests.txt by its first field. |
| `JOBS` | Runs at once, the number of cores by default. |
| `TEST_TIMEOUT` | Wall-clock limit of one run in seconds (900). A run that reaches it fails. |

Each line of dv/top/tests.txt gives a name, the testbench file list, the top module, the seed and
the plusargs, and `random-init:<module>` starts that module from a random state. A unit's seeds
are in dv/unit/<name>/seeds. Every run leaves its result, log and elaboration log in
build/test/<name>/seed<N>/. A test named in dv/known_failures.txt, with its reason, is printed as
a known failure and not counted, and one that passes again is printed as such so that it can be
taken out of the list.

## Layout

The block is laid out unit by unit, each unit from its own netlist of `make synth-units` but all
of them with one flow configuration (syn/config.mk) and one constraint file (syn/blx_unit.sdc):

```
make synth                    # both builds whole, timed at the slow corner
make synth-units              # every unit alone; SYN_UNIT_FILTER="fft eq" picks some
make pnr PNR_RUNS="unit-fft-single unit-eq-diversity"
make equiv EQ_RUNS="unit-fft-single"
make gate                     # the synthesized netlist from X and end to end
```

`PNR_RUNS` names folders under build/syn/, and without it `make pnr` lays out two small units
only. A unit that changes can be laid out again alone, in 2 to 63 minutes on two shared cores,
the units are cut where most signals are registered on at least one side, and the unit
constraints give every port 40 percent of the period, which is harsher than the whole design.
What a unit run cannot show is the wiring and clock skew between units, and the whole design has
not been laid out yet. syn/README.rst gives the settings, and doc/synthesis.rst the per-unit
results, the equivalence checks of the routed netlists and the netlist simulations.

## Status

This is release 1.1. Every unit of the architecture is built and runs at the top level in both
builds: ingest and sample buffer, hop sequencer and timebase, the four-engine acquisition pool,
tracking, the shared FFT, channel estimation with the diversity combiner and the Newton-Raphson
MMSE, the soft demapper with its output FIFO, the scheduler, link statistics and the register
file. What works, as the tests show it:

- 32 single-antenna links or 16 dual-antenna links on the same ports, QPSK and 16-QAM chosen per
  link, pilot smoothing, per-stream digital gain.
- Resynchronization on every hop: warm searches over +-16 samples with the fractional CFO, cold
  searches over integer offsets of -2 to +2 subcarriers, CFO carried across hops by the frequency
  ratio, flywheel on a miss and a return to cold after the programmed number of misses.
- A sync search that gathers the energy of paths up to three samples apart and places the hop's
  timing one sample after the first path, so every path it finds lies inside the equalizer's
  channel model.
- Interference-aware LLR erasure, off after reset and switched per link at its hop boundary: a
  decision unit beside the MMSE division, bin erasure on the decision error scaled per data bin
  and decision magnitude, and burst erasure of whole symbols on the null power, with burst symbols
  kept out of the noise estimate, the stored pilots, the phase loop and fine timing.
- Retune requests issued at each link's apply point, in rotating order, with late ones counted.
- Deadline-ordered admission with stated wait bounds, dropped symbols delivered in place as
  one-beat packets, and shadow configuration applied at each link's hop boundary.
- LLRs and equalized bins bit-identical to the reference model on every top-level test, and
  bit-identical for a link alone and beside 31 loaded, noisy and reacquiring neighbours, with
  erasure off and on.
- Pilot smoothing that turns the stored pilots by the link's common phase step, and blends only
  once that step is steady.
- Every handshake output and the interrupt held low by the reset level, from time zero and from
  any initial state.

The reference model (dv/model/ref) is written from the specification alone, and the top-level
tests compare every LLR packet and every equalized bin with it. The stimulus is drawn from
constrained-random classes, and a random regression runs every link of each build with random
settings, commands, backpressure and overflow on four seeds.

### Release 1.1

Release 1.1 adds interference-aware LLR erasure (equalizer section of the specification, the
ERASE_CFG, ERASE_ACTIVE and ERASE_COUNT registers and the burst interrupt cause) and the
multipath sync search (acquisition section). With erasure off every LLR and register reads as it
would without the feature, and every test of release 1.0 passes with it off. The new search
changes what a hop's timing reports (one sample after the first path) and the reset value of the
search threshold in CFG (0x7C, where it was 0x71). It also registers two paths that sat near zero at release 1.0
(tracking's frequency loop and the register file's read data, so a read's data now comes two
cycles after its address handshake), passes the hop sequencer's link number as a constant input,
and draws the order and gaps of every register access in the top-level tests.

At this release both builds meet their clock in the synthesized netlist, and the targets in the
table below are met except the ones marked as failing there, which the known issues explain.
All sixteen unit layouts are at sign-off and proved equal to their RTL, each on this release's RTL
or, for the ingest and the sample buffer, on RTL unchanged since release 1.0 (doc/synthesis.rst).
No data corruption or hang is known. Five top-level lines are listed in dv/known_failures.txt, two
of them failing under Verilator's draws only.

Decision-directed channel tracking, hop-set blacklisting, four antennas, the 64-point mode and the
transmitter sharing the FFT are not in it. The known issues below hold for this release.

### Release 1.0

Release 1.0 held every unit of the first architecture, with every target of the table below met
at the time, the full design meeting its clock in the synthesized netlist, all sixteen unit
layouts at sign-off and proved equal to their RTL, and the synthesized netlist running two hops
against the model from X.

## Measured results

Each figure names the make target and test that measured it. The simulation figures come from
runs of release 1.1's RTL (the CI script on a clean clone for the counts of tests and proofs, a
separate run for the mutants, the named lines for the rest), and the synthesis and layout figures from the RTL of
this release, as doc/synthesis.rst says unit by unit.

| quantity | target | single build | diversity build | make target (test) |
|---|---|---|---|---|
| lone-link latency, last sample to last LLR beat, worst over every link, offset -16 to +16, both modulations, first and last symbol | 200 cycles | 152 | 187 | `make test` (top_latency, top_latency_middle, top_latency_upper, top_latency_div, top_latency_div_upper) |
| the same with LLR erasure on | 200 cycles | 152 | 187 | `make test` (top_latency_erase, top_latency_div_erase) |
| FFT core's last output bin to the last LLR beat, lone link | | 59 | 62 | `make test` (top_latency lines) |
| latency with every link finishing together, erasure off and on | 1,500 cycles | 1,113 | 1,117 | `make test` (top_full_load, top_full_load_div, top_full_load_erase, top_full_load_div_erase) |
| first data symbols equalized when all sync windows end together | all | 96 of 96 | 48 of 48 | `make test` (top_full_load, top_full_load_div) |
| hops acquired at 8 dB, offsets +-16 samples and +-20 kHz | 99% of 2,000 | 2,016 of 2,016 | | `make test` (top_acq_8db) |
| searches acquired at 8 dB, pool alone | 99% | 2,000 of 2,000 | 200 of 200 | `make test` (acq_pool) |
| hops acquired over two equal paths at 30 dB (a pilot in the null), every path at -1 to +2 from the timing | 99% | 254 of 256 (99.2%) | 238 of 240 (99.2%) | `make test` (top_acq_multipath, top_acq_multipath_div) |
| acquired hops whose data symbols 0 to 2 are within 1 dB EVM of symbols 3 to 13, same channel | all | 113 of 254 (fails) | 82 of 238 (fails) | `make test` (top_acq_multipath, top_acq_multipath_div) |
| false hits on noise alone, pool, seeds 1 to 3 | no more than release 1.0 (0 of 6,000 warm, 1 of 3,000 cold, 0 of 1,500 diversity) | 0 warm, 1 cold | 0 | `make test` (acq_pool) |
| mean CFO error of noise-free searches over +-20 kHz | 30 Hz | +2.4 to +3.4 Hz | | `make test` (acq_pool) |
| link alone against link under load, four hops in 16-QAM with smoothing and an output stall, erasure off and on | bit-identical | 49 of 49 packets | 49 of 49 packets | `make test` (top_load, top_load_div, top_erase_load, top_erase_load_div) |
| post-equalizer EVM of the design's own bins, 30 dB, two-path channel, against the float model | within 0.5 dB | -25.62 / -25.63 dB | -30.00 / -30.03 dB | `make test` (top_evm, top_evm_div) |
| clean bins erased, erasure on with the reset settings, 8 dB and 30 dB, QPSK and 16-QAM | 0.1% | 0 of 21,280 at 8 dB, 0 of 21,280 at 30 dB | 0 at 8 dB, 1 of 10,640 16-QAM bins at 30 dB | `make test` (top_erase_clean_8db, top_erase_clean_30db, top_erase_clean_div_8db, top_erase_clean_div_30db) |
| clean symbols judged bursts, same runs | 0.1% | 0 of 1,064 at each SNR | 0 of 1,064 at each SNR | `make test` (same lines) |
| tone 20 dB over the noise on one data bin, flat channel, symbols after the first of each hop erased | 99% | QPSK 511 of 513, 16-QAM 511 of 513 | 513 of 513 | `make test` (top_erase_tone, top_erase_tone_qam, top_erase_tone_div) |
| wrong-sign LLRs of magnitude 8 or more, same runs, erasure off against on | ten times fewer | 128 to 10, 195 to 18 | 120 to 7 | `make test` (same lines) |
| the same tone over the two-path channel, where it can fade | 99% | 192 of 201 (fails) | | `make test` (top_erase_tone_fade) |
| burst symbols erased whole, bursts 20 dB over the floor mid-hop and from a hop's first data symbol | all | 6 of 6 | 6 of 6 | `make test` (top_erase_burst, top_erase_burst_div) |
| mean CSI of the clean symbols after the bursts against the run without them | within 1 dB | 0.61 dB | 0.50 dB | `make test` (same lines) |
| symbols blended by smoothing, QPSK, shift 2, at 8, 15 and 30 dB | | 9.0%, 14.0%, 64.9% of symbols (at most 79%) | | `make test` (top_blend) |
| tests passing | all | 155 of 158 runs pass, and the other three are lines listed in dv/known_failures.txt | | `make test` |
| RTL line and branch coverage, unit and top-level tests together, as verilator_coverage counts them | 90% | lines 93.9% (2,995 of 3,189), branches 94.6% (4,833 of 5,108), every cover point of the test plan hit | | `make coverage` |
| formal proofs (FIFO, ingest, scheduler at 2 links) | all pass | 8 of 8 | | `make formal` |
| scheduler proof fails on a planted two-cycle grant delay (a deliberate test bug on a copy) | fails | fails | | `make formal-faults` |
| mutants killed or waived | all 48 rows | 43 killed, 2 waived as equivalent, 3 known survivors (M040, M050, M054) not counted | | `make mutants` |
| cells, slow corner | | 493,827 | 496,336 | `make synth` |
| setup slack in the netlist, slow corner, 2,604 ps | 0 ps | +24.9 ps (0 failing) | +28.7 ps (0 failing) | `make synth` |
| setup slack with the layout estimate | 0 ps | +10 ps | +19 ps | `make synth` |
| unit layouts at sign-off, both corners | 16 of 16 | 16 of 16 on the RTL of release 1.1 | | `make pnr` |
| routed unit netlists proved equal to their RTL | 16 of 16 | 16 of 16 on the RTL of release 1.1 | | `make equiv` |

doc/verification.rst, doc/coverage.rst, doc/formal.rst and doc/synthesis.rst give the detail.

## Known issues

Each line is a weakness found by a test, a probe or by reasoning, or a step not run, with its
reason. dv/known_failures.txt lists the tests that fail and are kept in the suite, each with its
reason.

- The whole design has not been laid out. It is laid out unit by unit, and a unit run cannot show
  the wiring and clock skew between units.
- Over two equal paths, the first data symbols of many acquired hops are more than 1 dB worse in
  EVM than the hop's later symbols (top_acq_multipath and top_acq_multipath_div, listed as known
  failures). Acquisition itself meets its target there, and every path lies inside the
  equalizer's model, but the search leaves about 1 kHz of CFO on half of these hops and up to
  4.2 kHz on the worst, which tracking removes only over the first symbols. Release 1.0 failed the
  same check on 125 of 197 hops. Two paths at +16 and +17 with a pilot in the null still miss
  most of their searches, because the second path lies past the search span (2 of 256 and 2 of
  240 hops in those lines). Verilator's draws in `make coverage` place the first path at +16 far
  more often, and there the same lines miss 14 of 256 and 14 of 240 hops (5.47% and 5.83%, against
  the 1% target), every miss at +16 and +17, while every hop with both paths inside the span is
  acquired (192 of 192 and 167 of 167).
- A tone that falls in a faded bin can move a point onto a neighbouring point, where the decision
  error cannot see it, so it is not erased (top_erase_tone_fade, a known failure: 192 to 194 of 201
  symbols in the simulator's runs and 182 of 201 under Verilator's draws, against 99%). Other limits of the erasure are stated in the equalizer section: a burst
  on one antenna alone in the diversity build mixes steps of one and two symbols in the next
  phase value, the bin test ignores pilot smoothing and loses sensitivity above 48 dB, and raising
  a stream's gain by 2^b or more at a hop boundary makes the hop's first symbols bursts.
- The burst test judges clean symbols bursts above about 30 dB. The CFO that the search leaves
  (539 Hz rms at 30 dB, more with a strong echo) leaks data power into the null bins of a hop's
  first symbols until tracking removes it, and at high SNR that leakage outgrows the noise. While a
  stream's estimate rests on one symbol, a symbol must also pass the estimate its restart replaced,
  which keeps top_erase_clean_30db at 0 bursts, but top_erase_clean_30db run by hand at 40 dB
  (seeds 82 and 101) judged 14 and 16 of 1,064 clean symbols bursts, most of them on a hop's first
  symbol against the carried estimate, and a false burst keeps its CPE from tracking, so the next
  symbols leak too. A link's first hop after a cold start has no carried estimate, and a draw of
  the statistics gives it about 7 false bursts in 10,000 second symbols.
- Three mutants of this release's draws survive (M040, M050 and M054 in
  dv/mutants/known_survivors.tsv). M040 and M050 change the reset value of a control register that
  is loaded before its first use in every legal sequence, so no test can reach them, and a checker
  assertion now states that sequence (tracking's first CPE of a link is a first-of-hop one, and the
  search engine clears the metric's counters before its first correlator output). M054 loads the
  equalizer's carried noise length one cycle later, from a register that holds until the next
  symbol, so it stores the same value. Both waivers the mutant table allows are in use, no
  equivalence proof has been written, and the three are not counted as killed.
- The netlist slack moves from run to run by a few tens of picoseconds, because the synthesis tool
  trades spare time for area: on this release's final RTL the first run missed by 149.4 ps in the
  decision unit and the second by 1.8 ps on a bin-path product that had met by +32.6 ps, and both
  were mended (doc/synthesis.rst). The diversity scheduler's unit layout passes with +5.4 ps of
  setup slack, on an input port path under the unit constraints' 40 percent input budget.
- The scheduler's proof (`make formal`) runs at two links and one engine and is bounded at depth
  18, which follows every wait that begins by cycle 10 past its bound. It is not unbounded: deeper
  runs grew about twice per cycle, and an unbounded run did not finish within 15 minutes. It
  asserts the longest waits the harness reaches (6 cycles for the FFT and 5 for a search, both
  reached by its cover, none longer in a cover run of depth 26), and `make formal-faults` shows
  that a two-cycle delay of one link's grants fails it. That check runs outside CI. The
  simulation checker asserts the specification's bounds for the full build, and how close the
  full build comes to them has not been measured.
- Smoothing blends the pilots only once the common phase step is steady to within about 3
  degrees, so it stays off while tracking's phase loop pulls in after a cold search, and it blends
  fewer symbols at low SNR: in QPSK at shift 2, 9.0% of symbols at 8 dB, 14.0% at 15 dB and 64.9%
  at 30 dB, against at most 79%, since the first three symbols of a hop never blend (top_blend,
  single build only).
- The fine-timing shift of tracking is limited to -2 to +1 samples, since +2 would need the sample
  after the one that closed the symbol.
- Two lines fail under Verilator's own random draws in `make coverage` and pass in the simulator,
  and dv/known_failures.txt lists them. In top_pilot_null_div 3 of 16 hops miss, each with its
  paths at +16 and +17 samples, the limit given above. In top_erase_burst the first clean symbol
  after a burst on a hop's symbols 0 to 2 has its CSI 1.04 dB below the run without the burst
  (limit 1 dB). With the burst its noise estimate is the previous hop's carried one, and tracking's
  increment also differs after three bursts without a phase update; which of the two gives how
  much has not been examined.
- The random regression requires in EVENT_COUNT every retune that clearly waited 40 samples and
  prints those within a few cycles of the edge as undecided, because the RF model counts a sample
  up to the cycle of the handshake while the block sees it through its tick about three cycles
  later, and the specification does not give that edge to the cycle. As before, the check sets no
  upper bound on the count. Its epoch check allows STATUS 3 cycles to show a new epoch after the
  apply strobe, a margin the testbench assumes and the specification does not state.
- The ready pattern of the output and retune ports draws its stall with a constraint of the form
  `x == (roll < pct ? a : b)`, which Verilator's solver does not draw in the stated shares. Under
  Verilator 88% of spans stalled where 10% were meant, so the coverage runs see more backpressure
  than the simulator's.
- The coverage runs keep Z3 as Verilator's solver for randomize(). Yices answered the same queries
  in about a tenth of the CPU time, but a full coverage run with it has not passed: top_smooth_cold
  then picked a cold hop whose real search left 1,510 Hz where the line needs 1.7 to 2.5 kHz
  (doc/coverage.rst).
- The scheduler's admission monitor in the top-level tests ignores cases it cannot judge from the
  ports (a head under 5 cycles old, ages within 2 cycles, a window within 2 samples of the
  intactness limit), so a fault inside those margins would go unseen there. The scheduler's own
  checker and unit test still see them.
- CI (`bash .ci/run`) on a clean clone of this release's final RTL, with nothing else running on
  the eight cores, passed (214 passed, 0 failed) in 3,341 s of wall time, against the half hour
  aimed at. `make coverage` is the long pole (3,340 s, of which the top-level latency sweeps,
  top_acq_8db and the random lines take 500 to 900 s each), while `make test` took 964 s and
  `make mutants` 945 s beside it. Verilator's solver for randomize() takes three quarters of a
  random line's CPU time, and Yices would cut it, as an item above says.
- blx_eq_prep.sv holds a little over 600 lines of logic and was not split.
- The layout's pin keepout acts on `fakeregfile_128x64` alone. The `fakeram7_*` macros of the
  platform, which no array uses today, have the same narrow gap between pins and supply rails and
  would need it too, which has not been tried.
