#!/usr/bin/env python3
"""Double-precision model of decision-directed channel tracking, on the receiver model of
blx_float_rx.py and a transmitter and two-path channel drawn here as the testbench draws them.

Usage: blx_float_ddt.py [--quick] [--out FILE]
       blx_float_ddt.py --run RUN_FILE RESULT_FILE [--shift S]

The first form prints the results table of the tracking section of the specification and writes
it to FILE. The second takes the run file of blx_float_rx.py, runs the link with tracking off and
on, and writes the EVM of each against the sent points.
"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import blx_float_rx as rx  # noqa: E402

RMS = 300.0
SLOT_LEN = rx.SLOT_LEN
BOUNDARY = 200
CP_LEN = 8
ACTIVE_FIRST = 40
USED_BINS = [b for b in range(-12, 13) if b != 0]
DATA_SYMBOL_FIRST = 80
HOP_OFFSET_MAX = 8
CFO_HZ_MAX = 20.0e3
SECOND_GAIN = 0.5

# Tracking: the pilot interpolation's weight in the blend is 2^-BLEND_SHIFT
BLEND_SHIFT = 1
AVERAGE_SHIFT = 3

# What brings the state to a symbol's phase before its update: its decisions, or its pilot step
UPDATE_TURN = "decisions"


class Tracking:
    def __init__(self, enable=0, shift=AVERAGE_SHIFT):
        self.enable = enable
        self.shift = shift


class TrackedLink(rx.Link):
    """The release's link with decision-directed tracking. With tracking off, process() returns
    what the release's does, which main() checks on every run."""

    def __init__(self, samples, tracking):
        super().__init__(samples)
        antennas = samples.shape[0]
        self.tracking = tracking
        self.active = Tracking(0)
        self.state = np.zeros((antennas, len(rx.DATA_BINS)), dtype=complex)
        self.seeded = np.zeros(antennas, dtype=bool)
        self.state_seeded = np.zeros(antennas, dtype=bool)
        # NCO phase, increment and corrected advance of the link's last job, in turns
        self.last_phase = 0.0
        self.last_inc = 0.0
        self.last_advance = 0.0
        self.skip = set()
        self.trace = []
        self.blended = False

    def process(self, hop, symbol):
        if self.last_hop is not hop:
            # settings of the hop, taken at its first job
            self.active = Tracking(self.tracking.enable, self.tracking.shift)
        job = self.front_end(hop, symbol)
        pilots, follows, rho = self.pilot_stage(job)
        phase, inc, shift_step = job.phase, job.inc, job.shift_step

        # Predicted turn from the last step, corrected by what the loop changed in the NCO's
        # advance since: P = S_n + (adv_n - d_n inc_n) - (adv_n+1 - d_n+1 inc_n)
        distance = rx.SYMBOL_LEN + shift_step
        advance = phase - self.last_phase
        predicted = np.angle(self.step) / (2 * np.pi) + self.last_advance \
            - (advance - distance * self.last_inc)
        usable = follows and self.step_valid
        last_step = self.step
        self.last_advance = advance - distance * inc
        self.last_phase = phase
        self.last_inc = inc

        self.step_stage(job, follows, rho)

        channel = pilots @ rx.INTERP.T
        data = job.spectrum[:, rx.DATA_BINS % rx.FFT_LEN]

        # Blend with the carried estimate, turned to this symbol by the predicted turn and the
        # window move. The state is valid only when this job follows the one that wrote it.
        tracking = self.active
        move = np.exp(2j * np.pi * rx.DATA_BINS * shift_step / rx.FFT_LEN)
        state_valid = self.state_seeded & follows
        self.blended = bool(tracking.enable and usable and np.all(state_valid))
        if self.blended:
            carried_state = self.state * np.exp(2j * np.pi * predicted) * move
            channel = carried_state + (channel - carried_state) / 2.0 ** BLEND_SHIFT
        self.turn_record = (usable, predicted, last_step, job.window_count, phase, inc, shift_step)

        equalized, csi = self.equalize(job, channel, data)

        # Update from this symbol's decisions. The state is first brought to this symbol's phase:
        # by the predicted turn where the blend used it, then by the angle between the decisions
        # and the turned state over the bins that are not erased. An unseeded state starts from
        # the symbol's own pilot interpolation.
        if tracking.enable:
            turned = self.state * move
            if usable:
                turned = turned * np.exp(2j * np.pi * predicted)
            decided = data / job.point
            kept = ~self.erased[None, :] & state_valid[:, None]
            correlation = np.sum(np.where(kept, decided * np.conj(turned), 0.0))
            if UPDATE_TURN == "pilot step":
                turned = self.state * self.step * move
            elif abs(correlation) > 0.0:
                turned = turned * correlation / abs(correlation)
            base = np.where(state_valid[:, None], turned, pilots @ rx.INTERP.T)
            updated = base + (decided - base) / 2.0 ** tracking.shift
            self.state = np.where(self.erased[None, :], base, updated)
            self.state_seeded = np.full(len(self.state_seeded), not job.burst)
        return equalized, csi


# Transmitter and channel

def sync_bins():
    bins = np.zeros(rx.FFT_LEN, dtype=complex)
    for value, k in zip(rx.SYNC_VALUES, rx.SYNC_BINS):
        bins[k % rx.FFT_LEN] = value
    return bins


def symbol_wave(bins):
    time = np.fft.ifft(bins) * rx.FFT_LEN * RMS / np.sqrt(len(USED_BINS))
    return np.concatenate([time[rx.FFT_LEN - CP_LEN:], time])


def draw_points(rng, mod16, count):
    levels = rx.QAM16_LEVELS if mod16 else rx.QPSK_LEVELS
    return rng.choice(levels, count) + 1j * rng.choice(levels, count)


class Scenario:
    def __init__(self, snr_db=15.0, mod16=1, antennas=1, hops=12, delay=None, second_gain=SECOND_GAIN,
                 smooth=0, erase=0, drop=(), burst=(), burst_db=20.0, cfo_hz=None, cfo_jump=None):
        self.snr_db = snr_db
        self.mod16 = mod16
        self.antennas = antennas
        self.hops = hops
        self.delay = delay
        self.second_gain = second_gain
        self.smooth = smooth
        self.erase = erase
        self.drop = drop
        self.burst = burst
        self.burst_db = burst_db
        self.cfo_hz = cfo_hz
        self.cfo_jump = cfo_jump


def transmit(scenario, seed):
    """Samples of one link, its sent points keyed (hop, symbol, bin), and the CFO and first
    sample of each hop"""
    rng = np.random.default_rng(seed)
    generator = rx.HopGenerator(seed & 0xFFFF or 1)
    generator.step()
    total = BOUNDARY + SLOT_LEN * (scenario.hops + 1) + 64
    signal = np.zeros((scenario.antennas, total), dtype=complex)
    cfo_top = scenario.cfo_hz if scenario.cfo_hz is not None else rng.uniform(-CFO_HZ_MAX, CFO_HZ_MAX)
    ppm = cfo_top / rx.carrier_hz(39)
    sent = {}
    hop_cfo = []
    for h in range(scenario.hops):
        freq = generator.freq()
        generator.step()
        cfo = ppm * rx.carrier_hz(freq)
        offset = int(rng.integers(-HOP_OFFSET_MAX, HOP_OFFSET_MAX + 1))
        hop_cfo.append((cfo, BOUNDARY + SLOT_LEN * h + ACTIVE_FIRST + offset))
        wave = [symbol_wave(sync_bins())]
        for s in range(rx.NUM_DATA_SYMBOLS):
            bins = np.zeros(rx.FFT_LEN, dtype=complex)
            bins[rx.PILOT_BINS % rx.FFT_LEN] = rx.PILOT_VALUES
            points = draw_points(rng, scenario.mod16, len(rx.DATA_BINS))
            bins[rx.DATA_BINS % rx.FFT_LEN] = points
            for j, value in enumerate(points):
                sent[(h, s, j)] = value
            wave.append(symbol_wave(bins))
        wave = np.concatenate(wave)
        start = BOUNDARY + SLOT_LEN * h + ACTIVE_FIRST + offset
        count = np.arange(start, start + len(wave))
        for a in range(scenario.antennas):
            delay = scenario.delay if scenario.delay is not None else int(rng.integers(1, 3))
            echo = scenario.second_gain * np.exp(2j * np.pi * rng.uniform())
            carrier = 2 * np.pi * rng.uniform()
            received = wave.copy()
            received[delay:] += echo * wave[:-delay]
            received *= np.exp(1j * (carrier + 2 * np.pi * cfo * count / rx.SAMPLE_RATE))
            if scenario.cfo_jump is not None:
                symbol, jump_hz = scenario.cfo_jump
                since = np.maximum(count - (start + rx.SYMBOL_LEN * (symbol + 1)), 0)
                received *= np.exp(2j * np.pi * jump_hz * since / rx.SAMPLE_RATE)
            signal[a, start:start + len(wave)] += received
    sigma = RMS / np.sqrt(2.0 * 10.0 ** (scenario.snr_db / 10.0))
    noise = sigma * (rng.standard_normal(signal.shape) + 1j * rng.standard_normal(signal.shape))
    for h, s in scenario.burst:
        first = BOUNDARY + SLOT_LEN * h + DATA_SYMBOL_FIRST + 40 * s
        scale = 10.0 ** (scenario.burst_db / 20.0)
        noise[:, first:first + 40] *= scale
    samples = signal + noise
    quantized = np.clip(np.round(samples.real), -2048, 2047) + 1j * np.clip(np.round(samples.imag), -2048, 2047)
    return quantized, sent, hop_cfo


def run(scenario, seed, tracking, release_check=False):
    samples, sent, hop_cfo = transmit(scenario, seed)
    link = TrackedLink(samples, tracking)
    release = rx.Link(samples) if release_check else None
    settings = rx.Settings(mod16=scenario.mod16, smooth_en=scenario.smooth, erase_en=scenario.erase)
    for model in (link, release):
        if model is not None:
            model.settings = settings
            model.start(BOUNDARY, 0, seed & 0xFFFF or 1)
    records = []
    mismatches = 0
    for count in range(samples.shape[1]):
        link.tick(count)
        if release is not None:
            release.tick(count)
        while link.jobs:
            hop, symbol = link.jobs.pop(0)
            release_job = release.jobs.pop(0) if release is not None else None
            if (hop.hop, symbol) in scenario.drop:
                continue
            equalized, _ = link.process(hop, symbol)
            if release_job is not None:
                reference, _ = release.process(*release_job)
                if not np.array_equal(reference, equalized):
                    mismatches += 1
            if hop.hop >= scenario.hops:
                continue
            usable, predicted, last_step, window_count, phase, inc, shift_step = link.turn_record
            cfo, start = hop_cfo[hop.hop]
            truth = cfo / rx.SAMPLE_RATE * (window_count + 15.5) - phase - inc * 15.5
            if scenario.cfo_jump is not None:
                jump = start + rx.SYMBOL_LEN * (scenario.cfo_jump[0] + 1)
                truth += scenario.cfo_jump[1] / rx.SAMPLE_RATE * max(window_count + 15.5 - jump, 0)
            records.append(dict(hop=hop.hop, symbol=symbol, hit=hop.hit, equalized=equalized,
                                blended=link.blended, burst=link.burst, usable=usable,
                                predicted=predicted, last_step=np.angle(last_step) / (2 * np.pi),
                                truth=truth, first=symbol == 0))
    # True step of each job against its predecessor in the same hop
    for previous, current in zip(records, records[1:]):
        current["true_step"] = None
        if previous["hop"] == current["hop"] and current["symbol"] == previous["symbol"] + 1:
            current["true_step"] = current["truth"] - previous["truth"]
    for record in records:
        record.setdefault("true_step", None)
        errors = [abs(record["equalized"][j] - sent[(record["hop"], record["symbol"], j)]) ** 2
                  for j in range(len(rx.DATA_BINS))]
        record["error"] = float(np.sum(errors))
        record["signal"] = float(np.sum([abs(sent[(record["hop"], record["symbol"], j)]) ** 2
                                         for j in range(len(rx.DATA_BINS))]))
    return records, mismatches


def evm_db(records, select=lambda record: True):
    chosen = [r for r in records if r["hit"] and not r["burst"] and select(r)]
    error = sum(r["error"] for r in chosen)
    signal = sum(r["signal"] for r in chosen)
    return 10.0 * np.log10(error / signal) if signal > 0 else float("nan"), len(chosen)


def turn_errors(records, key):
    values = []
    for r in records:
        if r["hit"] and r["usable"] and r["true_step"] is not None:
            values.append(360.0 * rx.wrap_turn(r[key] - r["true_step"]))
    values = np.abs(np.array(values))
    return float(np.sqrt(np.mean(values ** 2))), float(np.percentile(values, 99)), len(values)


def compare(scenario, seeds, shift=AVERAGE_SHIFT, release_check=True):
    """Tracking off and on over the same draws"""
    off_records, on_records = [], []
    mismatches = 0
    for seed in seeds:
        records, bad = run(scenario, seed, Tracking(0), release_check)
        off_records += records
        mismatches += bad
        records, _ = run(scenario, seed, Tracking(1, shift))
        on_records += records
    return off_records, on_records, mismatches


def run_file(run_path, result_path, shift):
    """Tracking off and on over the samples of a run file"""
    run = rx.read_run(run_path)
    raw = np.loadtxt(run["samples"], dtype=np.int64, ndmin=2)
    samples = (raw[:, 0::2] + 1j * raw[:, 1::2]).T
    sent = {}
    for row in np.loadtxt(run["points"], ndmin=2):
        sent[(int(row[0]), int(row[1]), int(row[2]))] = row[3] + 1j * row[4]
    boundary, first_hop, seed = run["start"]
    results = {}
    for name, tracking in (("off", Tracking(0)), ("on", Tracking(1, shift))):
        link = TrackedLink(samples, tracking)
        changes = sorted(run["config"])
        error = signal = 0.0
        points = blended = symbols = 0
        for count in range(samples.shape[1]):
            while changes and changes[0][0] == count:
                link.settings = rx.Settings(*changes.pop(0)[1:])
            if count == 0:
                link.start(boundary, first_hop, seed)
            link.tick(count)
            while link.jobs:
                hop, symbol = link.jobs.pop(0)
                equalized, _ = link.process(hop, symbol)
                symbols += 1
                blended += int(link.blended)
                for j, value in enumerate(equalized):
                    point = sent.get(((hop.hop - first_hop) & 0xFFFF, symbol, j))
                    if point is None:
                        continue
                    error += abs(value - point) ** 2
                    signal += abs(point) ** 2
                    points += 1
        results[name] = (10.0 * np.log10(error / signal) if signal > 0 else 100.0, points, blended,
                         symbols)
    with open(result_path, "w") as handle:
        handle.write(f"evm_off_db {results['off'][0]:.4f}\n")
        handle.write(f"evm_on_db {results['on'][0]:.4f}\n")
        handle.write(f"points {results['on'][1]}\n")
        handle.write(f"blended {results['on'][2]}\n")
        handle.write(f"symbols {results['on'][3]}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--quick", action="store_true", help="a quarter of the draws")
    parser.add_argument("--out", default="build/float_ddt/results.txt")
    parser.add_argument("--run", nargs=2, metavar=("RUN_FILE", "RESULT_FILE"))
    parser.add_argument("--shift", type=int, default=AVERAGE_SHIFT)
    parser.add_argument("--sweep", action="store_true", help="the blend weight and update turn")
    args = parser.parse_args()
    if args.run:
        run_file(args.run[0], args.run[1], args.shift)
        return
    if args.sweep:
        sweep()
        return
    draws = 2 if args.quick else 8
    seeds = list(range(101, 101 + draws))
    lines = []
    failures = []
    release_mismatches = 0

    def report(text):
        print(text, flush=True)
        lines.append(text)

    def require(condition, text):
        if not condition:
            failures.append(text)
            report(f"FAIL {text}")

    report(f"# {draws} links of 12 hops per line, two-path channel, second path 0.5 at 1 or 2 samples")
    report("case | build | tracking off (dB) | tracking on (dB) | gain (dB) | bins")

    def line(name, scenario, shift=AVERAGE_SHIFT, select=lambda record: True):
        nonlocal release_mismatches
        off, on, bad = compare(scenario, seeds, shift)
        release_mismatches += bad
        off_db, count = evm_db(off, select)
        on_db, _ = evm_db(on, select)
        build = "diversity" if scenario.antennas == 2 else "single"
        report(f"{name} | {build} | {off_db:.2f} | {on_db:.2f} | {off_db - on_db:.2f} | {20 * count}")
        return off, on, off_db, on_db

    for antennas in (1, 2):
        off, on, off_db, on_db = line("15 dB 16-QAM, smoothing off", Scenario(15.0, 1, antennas))
        require(off_db - on_db >= 1.0, f"15 dB gain below 1 dB with smoothing off, {antennas} antennas")
        later = lambda record: record["symbol"] >= 2  # noqa: E731
        blended = sum(r["blended"] for r in on if r["hit"] and later(r))
        chosen = sum(1 for r in on if r["hit"] and later(r))
        report(f"the same, symbols 2 to 13 only | {'diversity' if antennas == 2 else 'single'} | "
               f"{evm_db(off, later)[0]:.2f} | {evm_db(on, later)[0]:.2f} | "
               f"{evm_db(off, later)[0] - evm_db(on, later)[0]:.2f} | {20 * chosen} ({blended} symbols blended)")
        if antennas == 1:
            turn_source = on
        else:
            turn_source_div = on
        _, _, off_db, on_db = line("15 dB 16-QAM, smoothing on", Scenario(15.0, 1, antennas, smooth=1))
        require(off_db - on_db >= 1.0, f"15 dB gain below 1 dB with smoothing on, {antennas} antennas")
        line("30 dB 16-QAM, smoothing off", Scenario(30.0, 1, antennas))
        line("30 dB QPSK, smoothing off", Scenario(30.0, 0, antennas))
        line("15 dB QPSK, second path 0.25 at 4 samples", Scenario(15.0, 0, antennas, delay=4, second_gain=0.25))
        line("15 dB 16-QAM, second path 0.25 at 4 samples", Scenario(15.0, 1, antennas, delay=4, second_gain=0.25))
        line("30 dB 16-QAM, second path 0.25 at 4 samples", Scenario(30.0, 1, antennas, delay=4, second_gain=0.25))
        line("30 dB 16-QAM, second path 0.5 at 4 samples", Scenario(30.0, 1, antennas, delay=4))
        _, _, off_db, on_db = line("8 dB QPSK, smoothing off", Scenario(8.0, 0, antennas))
        require(on_db - off_db <= 0.2, f"8 dB QPSK loses more than 0.2 dB, {antennas} antennas")
        line("8 dB 16-QAM, smoothing off", Scenario(8.0, 1, antennas))

    report("")
    report("turn at 15 dB, 16-QAM | build | rms (deg) | 99th percentile (deg) | symbols")
    for name, records in (("single", turn_source), ("diversity", turn_source_div)):
        rms, p99, count = turn_errors(records, "predicted")
        report(f"predicted (last step and loop correction) | {name} | {rms:.2f} | {p99:.2f} | {count}")
        rms, p99, count = turn_errors(records, "last_step")
        report(f"last step alone | {name} | {rms:.2f} | {p99:.2f} | {count}")

    report("")
    report("chain break at symbol 6, 15 dB 16-QAM, single | symbols 7 to 9 off (dB) | on (dB) | blended on 7, 8, 9")
    breaks = [
        ("hop start (symbols 0 to 2)", Scenario(15.0, 1, 1), (0, 1, 2), None),
        ("dropped symbol", Scenario(15.0, 1, 1, drop=tuple((h, 6) for h in range(12))), (7, 8, 9), None),
        ("burst symbol, erasure on", Scenario(15.0, 1, 1, erase=1, burst=tuple((h, 6) for h in range(1, 12))),
         (7, 8, 9), None),
        ("window move", Scenario(15.0, 1, 1), (6, 7, 8), (6,)),
        ("CFO jump of 1.5 kHz", Scenario(15.0, 1, 1, cfo_jump=(6, 1500.0)), (6, 7, 8), None),
        ("no break", Scenario(15.0, 1, 1), (7, 8, 9), None),
    ]
    for name, scenario, symbols, move in breaks:
        off_records, on_records = [], []
        for seed in seeds:
            if move is not None:
                records_off, _ = run_with_moves(scenario, seed, Tracking(0), move[0])
                records_on, _ = run_with_moves(scenario, seed, Tracking(1), move[0])
            else:
                records_off, _ = run(scenario, seed, Tracking(0))
                records_on, _ = run(scenario, seed, Tracking(1))
            off_records += records_off
            on_records += records_on
        select = lambda record: record["symbol"] in symbols  # noqa: E731
        off_db, _ = evm_db(off_records, select)
        on_db, _ = evm_db(on_records, select)
        shares = []
        for s in symbols:
            chosen = [r for r in on_records if r["hit"] and r["symbol"] == s]
            shares.append(f"{sum(r['blended'] for r in chosen)}/{len(chosen)}")
        report(f"{name} | {off_db:.2f} | {on_db:.2f} | {', '.join(shares)}")

    report("")
    report(f"tracking off against the release's model: {release_mismatches} symbols differ")
    require(release_mismatches == 0, "tracking off differs from the release's model")
    os.makedirs(os.path.dirname(args.out) or ".", exist_ok=True)
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    if failures:
        print(f"{len(failures)} targets missed")
        sys.exit(1)
    print("all targets met")


def sweep():
    """EVM at 15 dB, 16-QAM, single build, for each blend weight and update turn"""
    global BLEND_SHIFT, UPDATE_TURN
    seeds = [101, 102, 103]
    scenario = Scenario(15.0, 1, 1)
    off = []
    for seed in seeds:
        off += run(scenario, seed, Tracking(0))[0]
    print(f"tracking off | {evm_db(off)[0]:.2f}")
    print("pilot weight | update turn | tracking on (dB)")
    for turn in ("decisions", "pilot step"):
        for shift in (1, 2, 3):
            BLEND_SHIFT, UPDATE_TURN = shift, turn
            on = []
            for seed in seeds:
                on += run(scenario, seed, Tracking(1, AVERAGE_SHIFT))[0]
            print(f"1/{2 ** shift} | {turn} | {evm_db(on)[0]:.2f}")


def run_with_moves(scenario, seed, tracking, symbol):
    original = TrackedLink.process

    def process(self, hop, job_symbol):
        if job_symbol == symbol and self.last_hop is hop:
            self.shift = max(self.shift - 1, -2)
        return original(self, hop, job_symbol)

    TrackedLink.process = process
    try:
        return run(scenario, seed, tracking)
    finally:
        TrackedLink.process = original


if __name__ == "__main__":
    main()
