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
  needs it (numerology, timebase, acquisition, tracking, FFT, equalizer, decision-directed
  channel tracking, scheduler, output, statistics, shared blocks, and hop-set blacklisting).
- doc/design_review.rst: the findings of the design reviews, their fixes and covering tests.
- doc/verification.rst and doc/coverage.rst: the test plan, its results and the coverage.
- doc/formal.rst and doc/synthesis.rst: the proofs and the synthesis and layout results.
- tools/README.rst: the tools, their versions and which one runs each step.

## Building and testing

The flow needs Verilator 5.052 with Z3 (which its randomize() asks in the coverage runs), slang,
Verible, SymbiYosys with Yices and Bitwuzla, Python 3, and the simulator, synthesis tool, router
and equivalence checker named in tools/README.rst. Layout also needs OpenROAD-flow-scripts with
its ASAP7 platform at `FLOW_HOME`. `make check-tools` says
which tool is missing.

The test command, which CI runs on a clean clone, is:

```
bash .ci/run
```

It runs every step of `make lint` (Verilator -Wall and slang on the shared blocks, on the hop-set
sub-units alone through the short file list that their unit benches read, and on both builds),
`make test` (unit and top-level tests in the simulator), every step of `make elab` (the synthesis
tool's check for latches, loops and bad drivers on the hop-set sub-units and both builds) and
`make formal` (SymbiYosys), and ends with a line `N passed, N failed`. The tests take every core,
and lint, elaboration and the proofs run beside them at a lower priority. The script prints each
step's time.

`make coverage` (Verilator line and branch coverage over the same tests), `make mutants` and
`make mutant-proofs` (the SymbiYosys equivalence proofs of mutants that no test can kill, which
`make mutants` also runs for the rows it needs) are not part of CI, because a CI run must finish
within 120 minutes on a machine that may have only two cores. They are run by hand before a
release is tagged and whenever a feature lands complete, and a release is not tagged while either
fails (doc/verification.rst, Continuous integration).

| Variable | Use |
|---|---|
| `TEST=<name>` | Runs one test: a unit test by its folder under dv/unit, or one line of dv/top/tests.txt by its first field. |
| `JOBS` | Runs at once, the number of cores by default. |
| `TEST_TIMEOUT` | Wall-clock limit of one run in seconds (900). A run that reaches it fails. |

Each line of dv/top/tests.txt gives a name, the testbench file list, the top module, the seed and
the plusargs, and `random-init:<module>` starts that module from a random state. A unit's seeds
are in dv/unit/<name>/seeds. Every run leaves its result, log and elaboration log in
build/test/<name>/seed<N>/. A line of dv/known_failures.txt gives a test's name, the failure
messages that it excuses in double quotes, and the reason. A run of that test is printed as a known
failure and not counted only when it fails and every ERROR or FATAL line of its log, other than the
closing count, holds one of those messages. Any other failure, a timeout or a build error counts
as failed, and a run that passes again is printed as such so that it can be taken out of the list.

## Layout

The whole design is far over 40,000 cells, so the block is laid out unit by unit, each unit whole
and at full size from its own netlist, and all of them with one flow configuration
(syn/config.mk) and one constraint file (syn/blx_unit.sdc). The units are the ten blocks below
the top, the reset synchronizer and the top's control block (context clear and the reset gate of
the handshake outputs), so they hold every cell of both builds: 19 runs, counting each unit once
per build where it takes the number of antennas.

```
make synth                    # both builds whole, timed at the slow corner, then every unit alone
make pnr                      # every unit run laid out, proved equal to its RTL; netlist tests
make pnr PNR_RUNS="unit-fft-single unit-eq-diversity"   # some runs only
make -j4 pnr JOBS=2           # four layouts side by side, two cores each
```

`make pnr` fails unless every layout reaches GDS with every net routed, no router DRC violation,
no constraint fault (a port without its minimum or maximum delay, an unclocked register, a loop)
and no negative setup, hold, recovery or removal slack at the slow and fast corners, every routed
netlist is proved equal to its RTL, and the synthesized single-build netlist passes its two tests
(from X, and end to end). A run whose netlist is missing is synthesized first. `make equiv` and
`make gate` run those steps alone. The unit constraints give every port 40 percent of the period,
which is harsher than the whole design, where most unit outputs come straight from a register.
Inside the block every unit's rst_n is the synchronized reset, so every unit run times recovery
and removal of its asynchronous clears at both corners. The top's rst_n pad keeps its false path.
What a unit run cannot show is the wiring and clock skew between units, and the release of the
synchronized reset across the whole block, which only a layout of the whole design would time.
Every layout is a full run from its netlist, and the tree holds no ECO or metal-change script.
syn/README.rst gives the settings, and doc/synthesis.rst the per-unit results, the equivalence
checks of the routed netlists and the netlist simulations.

## Status

This is main after release 1.1. Every unit of the architecture is built and runs at the top level
in both builds: ingest and sample buffer, hop sequencer and timebase, the four-engine acquisition
pool, tracking, the shared FFT, channel estimation with the diversity combiner and the
Newton-Raphson MMSE, the soft demapper with its output FIFO, the scheduler, link statistics and
the register file. What works, as the tests show it:

- 32 single-antenna links or 16 dual-antenna links on the same ports, QPSK and 16-QAM chosen per
  link, pilot smoothing, per-stream digital gain.
- Resynchronization on every hop: warm searches over +-16 samples with the fractional CFO, cold
  searches over integer offsets of -2 to +2 subcarriers, CFO carried across hops by the frequency
  ratio, flywheel on a miss and a return to cold after the programmed number of misses.
- A sync search that gathers the energy of paths up to three samples apart and places the hop's
  timing one sample after the first path, so every path it finds lies inside the equalizer's
  channel model.
- A fractional CFO from the search that no set of paths inside its window can bias: the sync body
  is two equal halves on the even bins, and both halves are correlated with the first 13 samples
  of one reference, so the CFO a search leaves is set by noise alone (about 120 Hz rms at 30 dB
  on every test channel, against up to 1.7 kHz before).
- Interference-aware LLR erasure, off after reset and switched per link at its hop boundary: a
  decision unit beside the MMSE division, bin erasure on the decision error scaled per data bin
  and decision magnitude, and burst erasure of whole symbols on the null power, with burst symbols
  kept out of the noise estimate, the stored pilots, the phase loop and fine timing.
- Decision-directed channel tracking, off after reset and switched per link at its hop boundary:
  a per-stream channel estimate of the 20 data bins, updated from the symbol's decisions and
  blended with the next symbol's pilot interpolation, turned by the window move and a predicted
  common phase turn, and restarted at every hop start, dropped symbol and burst symbol.
- Hop-set blacklisting, off after reset: a quality score per link and frequency from each hop's
  own results, a proposed set with hysteresis, a margin over the link's mean and a floor of 20
  frequencies, read as one snapshot, and an armed change of the active set at an agreed hop
  number, from which every retune request is drawn from the set.
- Retune requests issued at each link's apply point, in rotating order, with late ones counted.
- Deadline-ordered admission with stated wait bounds, dropped symbols delivered in place as
  one-beat packets, and shadow configuration applied at each link's hop boundary.
- LLRs and equalized bins bit-identical to the reference model on every top-level test, and
  bit-identical for a link alone and beside 31 loaded, noisy and reacquiring neighbours, with
  erasure and tracking off and on.
- Pilot smoothing that turns the stored pilots by the link's common phase step, and blends only
  once that step is steady.
- One reset path into the block: the synchronizer's second flop resets every unit, so a pulse on
  rst_n resets the whole block or nothing. Every handshake output and the interrupt are low from
  the moment rst_n falls, whatever state the flops power up in, because the level of rst_n clears
  that flop. A simulation must give rst_n a falling edge before the first clock edge (interface
  specification, Reset).

The reference model (dv/model/ref) is written from the specification alone, and the top-level
tests compare every LLR packet and every equalized bin with it. The stimulus is drawn from
constrained-random classes, and a random regression runs every link of each build with random
settings, commands, backpressure and overflow on four seeds.

### Since release 1.1

Three features of the later work have landed on main since release 1.1, none of them tagged yet
as a release, because `make coverage` and `make mutants` both fail on this RTL (known issues).

- The unbiased fractional CFO (acquisition and numerology sections). The sync body, the search's
  correlation and lag metric (twice the weaker half's power), the lags +17 and +18 now counted in
  the last windows, and the threshold's reset value (CFG, 0x66, where it was 0x7C) all changed, so
  every LLR differs from release 1.1's. A warm search also passes over every window whose cross
  term points more than a quarter turn away (Re X at or below 0), which keeps it off most
  sidelobes 16 samples late and halves its false hits on noise. Warm searches take 110 to 113
  cycles and cold ones 238 to 241. The architecture's condition that the search's sidelobes 16
  samples from the true peak never win at 8 dB is still not met for the early sidelobe when the
  guard symbol carries a signal (known issues), and its fallback was not built.
- Decision-directed channel tracking (the channel tracking section, the track_en and track_shift
  fields of CFG). With tracking off every LLR and register reads as it would without the feature,
  and CFG reads 0x00660420 after reset. Its update is cut into three modules, and it shares the
  unit phasor of the common phase step (blx_eq_phasor).
- Hop-set blacklisting (hop-set section), connected to the block in both builds: the per-link
  quality table updated after each hop's last packet with the hop's own settings and set, the
  proposal with its snapshot read and interrupt cause, the active set, the armed change with its
  refusals, the start set, and every retune drawn as the r-th member of the link's set through
  one shared set select. Its registers (SCORE_SELECT, SCORE_DATA, HOPSET_CFG, HOPSET_LEVEL,
  HOPSET_RETURN, NEXT_SET_LO, NEXT_SET_ARM, START_SET_LO/HI, ACTIVE_SET_LO/HI, PROPOSAL_LO/HI, and
  IRQ_STATUS bits 6 and 7) are in doc/registers.rst. With every register at its reset value (all
  40 frequencies, the quality update off) every retune request and LLR is release 1.1's. A hop
  whose last packet leaves after its slot is reclaimed, two apply points later, is booked at the
  reclaim, so an output stall of any length books every hop once with its own inputs. The
  feature is not complete: `make coverage` and `make mutants` fail on this RTL (known
  issues).

Beside them, CI runs lint, tests, elaboration and proofs only, most test runs are compiled before
they start and run on one core each, the equalizer's prep stage is cut into four modules, and the
mutant table's survivors are proved equal to the RTL by SymbiYosys miters (`make mutant-proofs`)
where no test can kill them. A start now always begins with a first-of-hop job, whatever the
epoch, a stop written two cycles after an apply or sync-close sample keeps that apply point or
search, a link's run count cannot wrap before the stream's own sample count, no reader reads a
sample-buffer word in its write cycle at any input rate (a search whose window is rewritten during
its reads misses, and a data symbol whose window is rewritten during the FFT feed's reads leaves
as a dropped symbol, counted and reported as one and leaving no equalizer, tracking or statistics
state), and the synchronized reset comes from the synchronizer's flop alone. The top's own logic
(context clear and the reset gate of the handshake outputs) sits in a block of its own beside the
reset synchronizer, so the units hold every cell, and `make synth` then `make pnr` synthesize, lay
out, prove and simulate all of them. Every stage of the block is cut with room for the synthesis
tool's redraws of its cells, and both builds meet in the netlist by more than 200 ps
(doc/synthesis.rst, Whole design). The figures below are of this RTL, and the make target and
test that measured each are named beside it.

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
transmitter sharing the FFT are not in it.

### Release 1.0

Release 1.0 held every unit of the first architecture, with every target of the table below met
at the time, the full design meeting its clock in the synthesized netlist, all sixteen unit
layouts at sign-off and proved equal to their RTL, and the synthesized netlist running two hops
against the model from X.

## Measured results

Each figure names the make target and test that measured it. The simulation figures come from
runs of this README's RTL: the CI script on a clean clone for the counts of tests and proofs, and
the named lines for the rest, some of them from runs on earlier RTL whose later changes (the
tracking RAM's checked enables, the rounding half decoded a stage early, the top's control block
and the hop sequencer's per-link command decode) are not expected to change any output after
reset, since every top-level line compares each LLR packet bit for bit with the reference model
and all of them pass on this RTL (`bash .ci/run` on commit d0c019e). The synthesis and
layout figures are from one run of `make synth` and then `make pnr` on the commit that
doc/synthesis.rst names.

| quantity | target | single build | diversity build | make target (test) |
|---|---|---|---|---|
| lone-link latency, last sample to last LLR beat, worst over every link, offset -16 to +16, both modulations, first and last symbol | 200 cycles | 154 | 189 | `make test` (top_latency, top_latency_middle, top_latency_upper, top_latency_div, top_latency_div_upper) |
| the same with LLR erasure on, and with erasure and tracking on | 200 cycles | 154, 154 | 189, 189 | `make test` (top_latency_erase, top_latency_div_erase, top_latency_erase_track, top_latency_div_erase_track) |
| FFT core's last output bin to the last LLR beat, lone link | | 61 | 64 | `make test` (top_latency lines) |
| latency with every link finishing together, tracking on | 1,500 cycles | 1,115 | 1,119 | `make test` (top_full_load_track, top_full_load_div_track; the other full-load lines in the CI run) |
| first data symbols equalized when all sync windows end together | all | 96 of 96 | 48 of 48 | `make test` (top_full_load, top_full_load_div) |
| hops acquired at 8 dB, offsets +-16 samples and +-20 kHz | 99% of 2,000 | 2,015 of 2,016 | | `make test` (top_acq_8db) |
| searches acquired at 8 dB, pool alone | 99% | 2,000 of 2,000 | 200 of 200 | `make test` (acq_pool) |
| hops acquired over two equal paths at 30 dB (a pilot in the null) | 99% | 256 of 256 | 240 of 240 | `make test` (top_acq_multipath, top_acq_multipath_div) |
| same channel: EVM of data symbols 0 to 2 less that of 3 to 13, mean over acquired hops, and hops within 2 dB | 0.5 dB, 99% | -0.27 dB, 88.7% (fails) | +0.02 dB, 87.5% (fails) | `make test` (top_acq_multipath, top_acq_multipath_div) |
| CFO left by the search at 30 dB, rms, flat / echo / two equal paths / cold hits over +-20 kHz | 300 Hz | 119.6 / 106.5 / 84.8 / 114.3 Hz (release 1.1: 139 / 645 / 1,706 / 863) | 82.4 / 89.8 / 67.1 / 77.9 Hz (release 1.1: 102 / 524 / 1,286 / 657) | `make test` (top_acq_cfo, top_acq_cfo_div) |
| the same at 8 dB | release 1.1 plus 10% | 1,647 / 1,531 / 1,095 / 1,379 Hz (release 1.1: 1,743 / 1,619 / 2,090 / 1,855) | 1,093 / 1,105 / 832 / 992 Hz (release 1.1: 1,264 / 1,298 / 1,533 / 1,390) | `make test` (top_acq_cfo_8db, top_acq_cfo_div_8db) |
| mean CFO error of noise-free searches, flat, echo and two equal paths, warm and cold | 10 Hz | -1.0 to +0.9 Hz, worst 11.7 Hz | | `make test` (acq_pool) |
| false hits on noise alone, pool, seeds 1 to 3 | release 1.0's 0 of 6,000 warm, 1 of 3,000 cold, 0 of 1,500 diversity (one warm hit a run allowed) | 0 warm, 0 cold | 0 | `make test` (acq_pool) |
| false hits on the same noise draws beside release 1.1, 100,000 warm / 50,000 cold / 25,000 diversity windows | no more than release 1.1 | 1 against 5 warm with the warm guard (2 without it), 6 against 4 cold (fails; 2 against 12 in a second 50,000) | 0 against 0 | `make -f dv/unit/acq_pool/noise_rates.mk` |
| link alone against link under load, four hops in 16-QAM with smoothing and an output stall, erasure and tracking off and on | bit-identical | 49 of 49 packets | 49 of 49 packets | `make test` (top_load, top_load_div, top_erase_load, top_erase_load_div, top_load_track, top_load_div_track, top_track_erase_load, top_track_erase_load_div) |
| post-equalizer EVM of the design's own bins, 30 dB, two-path channel, against the float model | within 0.5 dB | -26.87 / -26.91 dB | -31.07 / -31.10 dB | `make test` (top_evm, top_evm_div) |
| the same with tracking on, against the float model of tracking | within 0.5 dB | -28.20 / -28.23 dB | -32.09 / -32.14 dB | `make test` (top_track_float, top_track_float_div) |
| EVM gain of tracking at 15 dB, 16-QAM, two-path channel, smoothing off | 1 dB | 1.28 dB | 1.20 dB | `make test` (top_track_gain, top_track_gain_div) |
| the same with smoothing on, reported | | 1.08 dB | 1.01 dB | `make test` (same lines) |
| EVM change with tracking at 8 dB, QPSK | at most 0.2 dB worse | 0.94 dB better | 1.08 dB better | `make test` (top_track_8db, top_track_8db_div) |
| tap outside the interpolation model (0.25 at 4 samples), 15 dB, tracking off and on, reported | | -8.38 to -9.82 dB | -11.38 to -13.20 dB | `make test` (top_track_outside, top_track_outside_div) |
| tracking's state after hop starts, drops, bursts, window moves and hops with no valid step | the specification's rule | followed on every job | followed on every job | `make test` (top_track_breaks, top_track_breaks_div) |
| clean bins erased, erasure on with the reset settings, 30 dB and 40 dB, QPSK and 16-QAM | 0.1% | 0 of 21,280 at 30 dB, 0 of 31,360 at 40 dB | 1 of 29,120 at 40 dB | `make test` (top_erase_clean_30db, top_erase_clean_40db, top_erase_clean_div_40db, and the 8 dB lines) |
| clean symbols judged bursts, same runs, first hops after a start included | 0.1% | 0 of 1,064 at 30 dB, 0 of 1,568 at 40 dB | 0 of 1,456 at 40 dB | `make test` (same lines) |
| tone 20 dB over the noise on one data bin, flat channel, symbols after the first of each hop erased, lines run in QPSK at 21 dB and 16-QAM at 28 dB | 99% from 20.5 dB in QPSK and from 28 dB in 16-QAM, the SNRs at which the float calculation for one antenna reaches it (`make float-erase`, equalizer section, Statistics and defaults) | QPSK 513 of 513, 16-QAM 512 of 513 | 513 of 513 (QPSK) | `make test` (top_erase_tone, top_erase_tone_qam, top_erase_tone_div) |
| wrong-sign LLRs of magnitude 8 or more, same runs, erasure off against on | ten times fewer | 127 to 9, 198 to 18 | 122 to 8 | `make test` (same lines) |
| the same tone over the two-path channel, where it can fade | 99% | 192 of 201 (fails) | | `make test` (top_erase_tone_fade) |
| mean CSI of the clean symbols after the bursts against the run without them | within 1 dB | 0.50 dB | | `make test` (top_erase_burst) |
| symbols blended by smoothing, QPSK, shift 2, at 8, 15 and 30 dB | | 9.9%, 14.3%, 68.9% of symbols (at most 79%) | | `make test` (top_blend) |
| hop-set: wideband interferer at the signal's power on 8 of 40 frequencies, 15 dB elsewhere, settings shortened through the registers (known issues) | every one of the 8 proposed out within 400 hops, no clean one ever | all 8 out on 32 of 32 links by hop 56 (mean 51.5), no clean one out | 15 of 16 links by hop 56 (mean 53.1), link 14 not (fails, a known failure) | `make test` (top_hopset_interferer, top_hopset_interferer_div) |
| hop-set: counts over armed sets of 20 and 32 frequencies, chi-square against its 1 % point | every frequency used, below the point | 17.06 of 36.19 (set of 20), 42.43 of 52.19 (32), 2,032 hops a set, none unused | 12.59 and 37.11, 2,016 hops a set, none unused | `make test` (top_hopset_spread, top_hopset_spread_div) |
| hop-set: refusals, edges and restarts against the testbench's model of the set | the specification's rules | 24 status reads and 36 retune requests, all as the model | the same | `make test` (top_hopset_edges, top_hopset_restart and their diversity lines) |
| hop-set: a link alone and beside 31 loaded and interfered neighbours, proposal held at its floor of 20 | bit-identical | 0 of 775 packets differ, proposal of 20 | 0 of 775 packets differ, proposal of 20 | `make test` (top_hopset_load, top_hopset_load_div) |
| hop-set: lone-link latency and latency with every link finishing together, quality update on | 200, 1,500 cycles | 154, 1,115 | 189, 1,119 | `make test` (top_latency_hopset, top_full_load_hopset and their diversity lines) |
| tests passing | all | 255 of 259 runs pass, and the other four are the lines listed in dv/known_failures.txt, each failing on its listed messages alone (CI run of commit d0c019e) | | `make test` (in `bash .ci/run`) |
| RTL line and branch coverage, unit and top-level tests together, as verilator_coverage counts them | 90% | lines 95.3% (5,030 of 5,280), branches 94.8% (7,677 of 8,100), every cover point of the plan hit, over 173 runs on commit d0c019e, but `make coverage` fails: 31 runs fail under Verilator (known issues). Release 1.1: lines 93.9%, branches 94.6% | | `make coverage` |
| formal proofs (FIFO, ingest, scheduler at 2 links) | all pass | 8 of 8 tasks (five proofs, three cover runs) | | `make formal` |
| CI (`bash .ci/run`) on a clean clone | 15 minutes on eight cores, 90 on two | eight cores: 1,154 s (9,189 s of test run time), 268 passed, 0 failed, 4 listed known failures on their listed messages, on commit d0c019e (fails the aim, known issues); two cores (the script held to two cores while other work used the other six): 4,192 s (8,374 s of run time), 268 passed, 0 failed, on the same commit | | `bash .ci/run` |
| mutants killed, proved equal to the RTL or waived | all rows, at most 2 waived | fails. The whole table of 111 rows on commit d0c019e: 99 killed, 6 proved (M006, M019, M050, M066, M096, M122), 2 waived (M064, M112), M061 survived, the proofs of M040 and M054 failed, and M087 was a known survivor (doc/verification.rst, The whole mutant table on this RTL). Since then M040's proof passes with its rule restated to leave the CPEs of lost jobs free, and M087 is killed by the acquisition pool's tied-windows case, each run alone on the later commit (doc/formal.rst, Mutant equivalence proofs; doc/verification.rst, Mutants). M054 and M061 are not settled | | `make mutants`, `make mutant-proofs` |
| setup slack in the netlist, slow corner, 2,604 ps | 0 ps | +257.2 ps, no failing endpoint (733,873 cells); +259.7, +296.6 and +280.3 ps in the three probes of the margin | +292.6 ps, no failing endpoint (687,223 cells); +296.3, +312.6 and +276.7 ps in the probes | `make synth-single`, `make synth-diversity`; probes `make synth SYN_SEED=1`, `SYN_SEED=2`, `SYN_BUILD_PERIOD=1000000` |
| unit layouts at sign-off, both corners (setup, hold, recovery, removal, no constraint fault), routed netlists proved equal to their RTL, netlist tests | every unit run | 19 of 19 layouts and proofs, both netlist tests passed, from a clean checkout of commit 6612bfb, whose RTL and flow are this README's (`make synth` 348 s, `make pnr` 3,658 s on eight cores; doc/synthesis.rst, Layout) | | `make synth`, then `make pnr` |

doc/verification.rst, doc/coverage.rst, doc/formal.rst and doc/synthesis.rst give the detail.

## Known issues

Each line is a weakness found by a test, a probe or by reasoning, or a step not run, with its
reason. dv/known_failures.txt lists the tests that fail in the simulator and are kept in the
suite, each with the failure messages that it excuses and its reason, and
dv/known_failures_verilator.txt those that fail under Verilator alone.

Above the rated input of one sample per 64 cycles per stream the block accepts every beat, never
reads a sample-buffer word in its write cycle, and a data symbol lost during the FFT feed's reads
leaves as a dropped symbol in every respect (counted, reported and leaving no state). One case is
not guarded:

- A search result that arrives after the hop-set gather has reclaimed its hop's slot would still be
  written into the slot of the same parity. At the rated input every result arrives long before.

A stop written two cycles after an apply or sync-close sample keeps that apply point or search,
with a cold restart that was pending for it, by comparing for one cycle after the stop's pulse
(two while a diversity link's count difference is on its way). A sample accepted in that cycle
which puts a diversity link's streams out of step raises a skew error on the stopped link. No
directed test holds that skew, and the testbench cannot place an apply point in the second cycle.

- Every unit layout times the release of the synchronized reset at both corners, but the whole
  design, where the release runs from the synchronizer's flop to 81,592 flops (single build,
  `make synth`), has not been laid out.
- The equal-halves sync body repeats every 16 samples, so its correlation has a sidelobe 16 lags
  either side of the true peak, and a search that takes one reports a timing 16 samples off with
  confident wrong LLRs for the whole hop. A warm search now passes over windows whose cross term
  points more than a quarter turn away, which took the sidelobe 16 lags late off the failing hop
  of top_track_gain and cut the float model's late-sidelobe wins at 8 dB from 3 and 8 to 0 and 5
  of 20,000 (echo, two paths). The early sidelobe, whose cross term reads the guard symbol, is not
  helped: with a signal in the guard symbol it still wins in 13, 24 and 45 of 20,000 searches at
  8 dB (flat, echo, two paths), and never with a silent guard. The architecture's condition that
  these sidelobes never win at 8 dB is therefore not met, after two attempts (the equal halves
  with twice the weaker half, then the warm guard). Its fallback, a matrix correction of the
  cross term with the release's sync body, was not built, and a cold search keeps the rule
  without the guard (acquisition section, Sidelobes).
- The cold false-hit rate of the equal-halves search is not shown to be no higher than release
  1.1's on every draw. On the same noise it hit 6 of 50,000 cold windows against the release's 4,
  and 2 against 12 in a second 50,000, so 8 against 16 over the two. Warm hits are 1 against 5 of
  100,000 with the guard and diversity 0 against 0 of 25,000 (acquisition section, Verification).
  The pool bench allows one warm false hit per run of 2,000 windows, with its reason beside the
  limit.
- Over two equal paths with a pilot in the null, the first data symbols of an acquired hop are on
  average no worse than its later ones (-0.27 and +0.02 dB), but only 88.7 % and 87.5 % of hops
  have them within 2 dB, against 99 % (top_acq_multipath and top_acq_multipath_div, known
  failures). Symbols 8 to 10 of the same hops, held to the others the same way, are within 2 dB
  on about 91 %, so the spread comes from the channel, whose pilot in the null leaves the bins
  beside it with little SNR. The hops whose search left under 300 Hz and whose first symbols were
  up to 5.1 dB worse at release 1.1 have the same cause. Two paths at +16 and +17 still lie past
  the search span. They have not been run under Verilator with the new search.
- A tone that falls in a faded bin can move a point onto a neighbouring point, where the decision
  error cannot see it, so it is not erased (top_erase_tone_fade, a known failure: 192 to 194 of
  201 symbols in the simulator's runs and 182 of 201 under Verilator's draws, against 99%). Other
  limits of the erasure are stated in the equalizer section: a burst on one antenna alone in the
  diversity build mixes steps of one and two symbols in the next phase value, the bin test ignores
  pilot smoothing and loses sensitivity above 48 dB, a tone 20 dB over the noise is often missed
  at SNRs below those of the tone lines, where it carries points over a decision boundary, and
  raising a stream's gain by 2^b or more at a hop boundary makes the hop's first symbols bursts.
- Clean links at 40 dB judge no symbol a burst (0 of 1,568 and 0 of 1,456 in top_erase_clean_40db
  and top_erase_clean_div_40db). The first hops after a start gave 0 of 448 and 0 of 224 symbols,
  which cannot resolve the rate of about 7 in 10,000 that a draw of the statistics gave at release
  1.1.
- Decision-directed tracking: top_evm_track and top_evm_div_track compare the design with
  tracking against the release's float model, which does not track, so their margin can only
  catch a fault larger than the gain (top_track_float and top_track_float_div are the 30 dB check
  against the float model of tracking). The gain with smoothing on is reported, not enforced
  (1.08 and 1.01 dB). The second symbol of every hop or restarted chain never blends. The
  equalizer's fixed delays hold most of its registers, which a RAM would hold in far less area.
  The lone-link latency is 2 cycles longer in both builds with tracking off too (154 and 189
  cycles). The float model's tracking-off figures now share most of their code with the release
  model they are compared with, so that comparison can catch less than before.
- Hop-set blacklisting is connected but not complete (`make coverage` and `make mutants` fail on this RTL). The register
  file, which holds the quality slots and each link's reclaimed hop in flops, has 171,527 cells in
  the single build's unit synthesis, and its layout needs a setup margin of 100 ps in hold repair
  (doc/synthesis.rst).
- With the reset value of bad_level (0x8000) an interferer at the signal's power is never proposed
  out if its hops are still acquired, because such hops score about 29,000. top_hopset_interferer
  therefore runs with bad_level 0x2A00, k = 2 and a margin of 0x2000, and with seeds whose links
  visit the interfered frequencies early, so its hops needed (56 at most) are a figure of those
  seeds. The reset levels have not been tuned against a measured interferer. floor_level reaches
  at most 255 x 2^12 of window energy, which every window of the pool bench exceeded, so a quiet
  miss is only seen with windows 18 dB down.
- The hop-set lines shorten the settings through the registers (k, levels, hold time), the return
  line tests a hold time of one pointer visit, the body-pack-off and low-SNR links run 24 hops,
  which is far short of the margin rule's long-term behaviour (the section's rule runs cover it),
  the spread line runs without the reference model and allows missed searches, and a shadow write
  on the hop cycle is read back but not traced to the hop it applied to. The quality lines cannot
  tell the hop's own set from all 40 in the table's update, since a hop's frequency is always in
  its own set. The transmitter rolls each hop's guard noise from a generator shared by all links,
  so top_hopset_load sends no guard noise.
- CI took 1,154 s on eight cores on commit d0c019e, over its 15-minute aim, where it took 783 s
  on commit 3cb84b7 and 1,214 s on commit 66ed9ec. The test step is bound by its total run time
  (9,189 s over eight slots), most of it in the top-level lines, of which the 20 hop-set lines
  take 2,410 s. On two cores the script took 4,192 s, within the 90 minutes aimed at
  (verification plan, Continuous integration). In a shortened top_hopset_spread, switching off
  the admission monitor's per-cycle view of every link saved about a quarter of the CPU time, but
  two rewrites of it that kept its output were slower, and the only change that kept every log
  byte for byte saved 2.2 %, so none was made.
- The two netlist tests run the single build's netlist of `make synth` only, so the diversity
  netlist is never simulated, and gate-e2e compares LLR packets but not the equalized bins, since
  the netlist has no equalizer boundary. Where a unit's RTL holds an x (the acquisition pool, hop
  sequencer, FFT, equalizer and register file), its equivalence proof lets that x take any value,
  and every proof takes the RTL's register controls as given (doc/synthesis.rst, Equivalence).
- The acquisition pool's tied-windows case, which kills M087, relies on the lag metrics of its
  three copies of the reference being exactly equal. The bench checks the timing of the earliest
  window but not that the windows tie, so a change to the metric that broke the tie would turn the
  case into a plain single-path check without failing it.
- Netlist timing rests on margin shown by probes, not on a bound. Both builds meet in the netlist
  (`make synth`: +257.2 ps single, +292.6 ps diversity) and in three probes of the synthesis
  tool's redraws (`SYN_SEED=1`, `SYN_SEED=2` and an area-only build), so a change elsewhere is
  not expected to take a path below zero, but a change that adds logic to a stage can
  (doc/synthesis.rst, Whole design). Every unit netlist also meets under the unit constraints'
  port budgets.
- The block is laid out unit by unit, as the requirements allow past 40,000 cells, and the whole
  design has not been laid out, so the wiring and clock skew between units and the release of the
  synchronized reset across the block are not timed. The register file's layout needs a setup
  margin of 100 ps in hold repair, and the reset synchronizer a fixed core of 10 um square, which
  no other unit uses.
- `make coverage` fails on commit d0c019e, so none of the features is tagged as a release. Its
  figures meet the target (lines 95.3 %, branches 94.8 %, every cover point hit), but 31 runs that
  pass in the simulator fail under Verilator, and none of them is listed: 24 lines report FFT
  waits over the scheduler section's bounds (up to 10,400 cycles against 1,096; the scheduler
  checker's own wait assertion did not fire), top_hopset_spread has packets leave before their
  symbol closed, top_hopset_spread_div reached the 2,400 s limit, top_overflow, top_reset_glitch_div
  and env_selftest fail their own checks, the fft unit test marks CP beats lost that the model
  keeps, and the hop gather's checker fails thousands of times in its unit test. Whether each is
  Verilator's ordering or a fault of the design or testbench has not been examined
  (doc/coverage.rst, Results).
- `make mutants` fails on this RTL. M061 (the tracking read side's turn registers loaded on every
  lead_c0 cycle) survived its test, and the proof of M054 (the equalizer's prep stage) fails at
  the state RAM's word 0. Both rows' code changed after their last kill or proof, and neither
  has been examined.
- Mutants: M064 (extra writes of the diversity build's hold buffer) and M112 (the 16-QAM sign
  metric's select read one bit low, in the place of M072) are waived on arguments, neither of
  them proved. The proof of M040 assumes that a link's first CPE after reset whose job was not
  lost is first of hop. The tracking checker asserts that rule in simulation, but no proof covers
  the side that drives tracking (Formal proofs, Mutant equivalence proofs).
  The mutant proofs take x as 0 in both copies and are not part of CI. The rule behind
  M050, that the engine clears the metric's counters before its first sample, is proved on the
  engine, but the metric checker's a_counters_cleared accepts a correlator output in the clear
  cycle. M075 places M046's fault on the first-bin load, a stronger fault, since the count that
  M046 reset no longer has a reset. The whole table was last run on commit d0c019e
  (doc/verification.rst, The whole mutant table on this RTL).
- The RAM wrapper's checker leaves the first clock edge out of its address checks. A reset held
  from time zero takes effect only at that edge, and the lines that start from a random state
  then sampled the quality table's power-up address, which can lie past the end of its 1,280
  words. Any real access after reset is still checked.
- The scheduler's proof (`make formal`) runs at two links and one engine and is bounded at depth
  18, which follows every wait that begins by cycle 10 past its bound. It is not unbounded. The
  top-level tests measure the full build's waits at the ports: the longest FFT wait is 995 of
  1,064 cycles (top_stall) in the single build and 999 of 1,096 (top_random_div_2) in the
  diversity build, and the longest search waits 1,654 of 2,404 and 698 of 1,204 cycles, when
  every search comes due together (doc/verification.rst, measured before the tracking and
  equal-halves changes).
- Smoothing blends the pilots only once the common phase step is steady to within about 3
  degrees, so it stays off while tracking's phase loop pulls in after a cold search, and it blends
  fewer symbols at low SNR, since the first three symbols of a hop never blend (top_blend,
  single build only).
- The fine-timing shift of tracking is limited to -2 to +1 samples, since +2 would need the sample
  after the one that closed the symbol.
- Two lines failed under Verilator's own random draws in `make coverage` at release 1.1 and pass
  in the simulator, and dv/known_failures_verilator.txt lists them (top_pilot_null_div with paths at +16
  and +17, and top_erase_burst with a CSI 1.04 dB low after a hop-start burst).
- The environment self-test's derotator check fails under Verilator on seed 2, when one output
  rail saturates (9.0 to 9.3 LSB against a limit of 9). The simulator's seeds and Verilator's
  seed 1 pass. Whether the model or the limit is at fault has not been examined.
- The ready stall, the guard noise and the near landing are rolled outside the solver, and the
  environment self-test checks their shares under both simulators. The random regression's own
  rolls are still constrained fields whose shares under Verilator have not been measured.
- The random regression requires in EVENT_COUNT every retune that clearly waited 40 samples and
  prints those within a few cycles of the edge as undecided, because the RF model counts a sample
  up to the cycle of the handshake while the block sees it through its tick about three cycles
  later, and the specification does not give that edge to the cycle. The check sets no upper
  bound on the count. Its epoch check allows STATUS 3 cycles to show a new epoch after the apply
  strobe, a margin the testbench assumes and the specification does not state.
- The coverage runs keep Z3 as Verilator's solver for randomize(). Yices answered the same queries
  in about a tenth of the CPU time, but a full coverage run with it has not passed.
- The scheduler's admission monitor ignores, for its admission checks, cases it cannot judge from
  the ports (a head under 5 cycles old, ages within 2 cycles, a window within 2 samples of the
  intactness limit). The scheduler's own checker and unit test still see them.
- The layout's pin keepout acts on `fakeregfile_128x64` alone. The `fakeram7_*` macros of the
  platform, which no array uses today, have the same narrow gap between pins and supply rails and
  would need it too, which has not been tried.
