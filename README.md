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

## Documents

- doc/interface.rst: ports, packets, retunes, register map, ordering, reset and limits.
- doc/spec/: the datapath specification, one section per area, bit-exact where a reference model
  needs it (numerology, timebase, acquisition, tracking, FFT, equalizer, scheduler, output,
  statistics, shared blocks).
- doc/design_review.rst: the findings of the design reviews, their fixes and covering tests.
- doc/verification.rst: the test plan and its results.
- doc/formal.rst and doc/synthesis.rst: the proofs and the synthesis and layout results.
- sw/blx_ofdm_rx_regs.h: the register header for software.
- tools/README.rst: the tools, their versions and which one runs each step.

## Building and testing

The test command, which CI runs on a clean clone, is:

```
bash .ci/run
```

It runs `make lint` (Verilator -Wall and slang on both builds), `make test` (unit and top-level
tests in the simulator), `make elab` (the synthesis tool's check for latches, loops and bad
drivers on both builds), `make formal` (SymbiYosys), `make coverage` (Verilator line and branch
coverage over the same tests) and `make mutants`, and ends with a line `N passed, N failed`. One
test runs alone with `make test TEST=<name>`. `make synth` and `make pnr` run outside CI, and
tools/README.rst says which tool runs each step.

## Status

Every unit of the architecture is built and runs at the top level in both builds: ingest and
sample buffer, hop sequencer and timebase, the four-engine acquisition pool, tracking, the shared
FFT, channel estimation with the diversity combiner and the Newton-Raphson MMSE, the soft
demapper with its output FIFO, the scheduler, link statistics and the register file. What works,
as the tests show it:

- 32 single-antenna links or 16 dual-antenna links on the same ports, QPSK and 16-QAM chosen per
  link, pilot smoothing, per-stream digital gain.
- Resynchronization on every hop: warm searches over +-16 samples with the fractional CFO, cold
  searches over integer offsets of -2 to +2 subcarriers, CFO carried across hops by the frequency
  ratio, flywheel on a miss and a return to cold after the programmed number of misses.
- Retune requests issued at each link's apply point, in rotating order, with late ones counted.
- Deadline-ordered admission with stated wait bounds, dropped symbols delivered in place as
  one-beat packets, and shadow configuration applied at each link's hop boundary.
- LLRs bit-identical to the reference model on every top-level test, and bit-identical for a
  link alone and beside 31 loaded, noisy and reacquiring neighbours.

The reference model (dv/model/ref) is written from the specification alone, and the top-level
tests compare every LLR packet with it.

## Measured results

Each figure names the make target that measured it.

| quantity | target | single build | diversity build | make target (test) |
|---|---|---|---|---|
| lone-link latency, last sample to last LLR beat | 200 cycles | 154 | 189 | `make test` (top_latency, top_latency_div) |
| latency with every link finishing together | 1,500 cycles | 1,115 | 1,119 | `make test` (top_full_load, top_full_load_div) |
| first data symbols equalized when all sync windows end together | all | 96 of 96 | 48 of 48 | `make test` (top_full_load, top_full_load_div) |
| hops acquired at 8 dB, offsets +-16 samples and +-20 kHz | 99% of 2,000 | 2,016 of 2,016 | | `make test` (top_acq_8db) |
| searches acquired at 8 dB, pool alone | 99% | 2,000 of 2,000 | 200 of 200 | `make test` (acq_pool) |
| link alone against link under load | bit-identical | 35 of 35 packets | 35 of 35 packets | `make test` (top_load, top_load_div) |
| post-equalizer EVM at 30 dB, two-path channel, model against float model | within 0.5 dB | -27.11 / -27.15 dB | -30.92 / -30.93 dB (flat two-antenna) | `make test` (ref_model, seed 1) |
| RTL line coverage, unit and top-level tests together | 90% | 98.4% (both builds) | | `make coverage` |
| RTL branch coverage, unit and top-level tests together | 90% | 98.5% (both builds) | | `make coverage` |
| formal proofs (FIFO, ingest, scheduler at 2 links) | all pass | 8 of 8 | | `make formal` |
| cells, slow corner | | 413,912 | 415,023 | `make synth` |
| setup slack before layout repair, slow corner, 2,604 ps | 0 ps | -230 ps | -230 ps | `make synth` |
| setup slack with the layout estimate | 0 ps | +15 ps | +1 ps | `make synth` |

The EVM figures are those of the bit-accurate model, which the design matches packet for packet in
the top-level tests. doc/synthesis.rst, doc/formal.rst and doc/verification.rst give the detail.

## Known issues

Each line is a missed target, a weakness found by a test, a probe or by reasoning, or a step not
yet run, with its reason. dv/known_failures.txt lists the tests that fail and are kept in the
suite; it is empty at present.

- Timing at 384 MHz is not closed: `make synth` gives -230 ps in both builds before layout repair,
  with the worst paths in the equalizer (the MMSE output multiply and the bin path's signal
  products) and in other stages that hold a multiply together with a select or a table lookup
  (listed in doc/synthesis.rst). The layout estimate is +15 ps (single) and +1 ps (diversity),
  set by the equalizer's common-phase turn, but the whole design has not been laid out.
- `make pnr` lays out the units one by one: 10 of 15 unit runs meet setup and hold at both corners.
  The scheduler (both builds) misses hold on its input ports by up to 209 ps, the hop sequencer
  misses setup on input-port paths by about 17 ps, and the diversity equalizer misses hold by
  2.4 ps. The sample buffer and the whole design were not laid out, no routed netlist was checked
  for equivalence, and no gate-level simulation was run.
- The macro models return the old word for a read of the word being written in the same cycle.
  The platform's macros are described only by their timing, so this is our assumption. The sample
  buffer never relies on it (asserted in its checker), but the equalizer state RAM, the output
  FIFO and the FFT buffer have not been checked for such reads.
- The lone diversity link meets its 200-cycle latency target with 11 cycles to spare
  (top_latency_div, 189 cycles). Every stage added on the diversity path uses one of them.
- The scheduler's proof (`make formal`) runs at two links and one engine and is bounded at depth
  18, which follows every wait that begins by cycle 7 past its bound. It follows the design's head
  timing (due two cycles after a run's event, three after an admission) and the FFT's held offer.
  It is not unbounded: deeper runs grew by about twice per cycle, and an unbounded run did not
  finish within 15 minutes. The longest waits the harness reaches are 5 cycles against bounds of 9
  and 8, so a fault that adds a few cycles to a wait passes the proof. The wait bounds are also
  asserted in every simulation.
- `make coverage` now reports through verilator_coverage, and the if and case arms that end in a
  return inside a function, whose points Verilator never increments, count as misses instead of
  being left out. The coverage figures above come from the earlier script. The new driver has
  only been run on four unit tests, so the whole-regression figures are not measured yet, and
  both are expected to fall by the share of those arms.
- The credit-hold rule of the second review (S4) is checked in the scheduler unit test. The
  top-level stall test runs the case without checking it directly.
- The residual CFO of a search carries a fixed bias of about -190 Hz from the 4-bit sync reference
  (acq_pool unit test). Tracking's phase loop removes it after the first symbols of a hop.
- With pilot smoothing on, the common-phase loop lags during pull-in after a cold search, so the
  first symbols of such a hop have a higher EVM (equalizer section, pilots and smoothing).
- The random initial state run (the simulator started from random register values) was run by
  hand, not in `make test`, because the option belongs to the simulator and is not yet passed by
  the make include.
- The fine-timing shift of tracking is limited to -2 to +1 samples, since +2 would need the sample
  after the one that closed the symbol.
- Of the 30 mutants (`make mutants`), 27 were killed and 2 are waived as equivalent with their
  reasons. The lines of M030 and M031 in the demapper no longer exist: the metric stage was
  rewritten, and the level metric that held M030's unreachable bit is now sized to its range, with
  an assertion on it. Both rows are stale until the table names new lines, and M030 is still
  listed in dv/mutants/known_survivors.tsv.
