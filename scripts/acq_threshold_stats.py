#!/usr/bin/env python3
"""Float model of the sync search statistics behind the acquisition threshold.

Follows the acquisition section without the truncations: the 13-tap correlation of both sync
halves against one reference, lag metric, four-lag window, strong lags, the strong-lag metric S,
timing from the first strong lag, the hit test of the lag limit and the pair limit, and the
residual CFO from the cross term. The release's split-body search runs beside it on the same
draws (data, channel, CFO and noise), with its own sync body. With --cold it runs the hypotheses
of each cold round instead. With --warm-guard a warm search passes over every window whose cross
term lies outside the guard's angle.
"""

import argparse
import numpy as np

import gen_sync_table

FFT_LEN = 32
HALF_LEN = 16
WINDOW_LEN = 64
MAX_OFFSET = 16
LAG_COUNT = 2 * MAX_OFFSET + 1
WINDOW_LAGS = 4
CP_LEN = 8
SAMPLE_RATE = 1.536e6
SUBCARRIER = SAMPLE_RATE / FFT_LEN
USED_BINS = list(range(-12, 0)) + list(range(1, 13))
PILOT_BINS = [-11, -4, 4, 11]
# Body start in the transmitted burst: two data symbols, then the sync prefix
BODY_START = 2 * (FFT_LEN + CP_LEN) + CP_LEN
BLOCK = 50000
COLD_ROUNDS = [[0, -1, 1], [-2, 2, 0], [-1, 1, -2]]

# Release 1.1 sync body, +1 or -1 on every used bin, and its constants
RELEASE_VALUES = [+1, +1, +1, -1, -1, +1, +1, -1, +1, -1, +1, -1,
                  +1, -1, -1, +1, +1, -1, +1, +1, +1, -1, -1, +1]
RELEASE_DISTANCE = 13.98490
RELEASE_BIAS = -115 * 2 * np.pi / 2**16
RELEASE_THRESHOLD = 124
RELEASE_SINGLE_THRESHOLD = 113
# Warm guard by its half angle in degrees: Re(X) > k |Im(X)|
GUARD_FACTORS = {"90": 0, "45": 1, "27": 2}


class Estimator:
    """One sync body with its reference, correlation, lag-limit constant and CFO distance."""

    def __init__(self, name, body, ref, split, ref_energy, distance, bias, threshold,
                 pair_factor=19, lag_metric="sum", edge_lags=0):
        self.name = name
        self.edge_lags = edge_lags
        self.lag_metric = lag_metric
        self.pair_factor = pair_factor
        self.body = body
        self.ref = ref
        self.split = split
        self.ref_energy = ref_energy
        self.distance = distance
        self.bias = bias
        self.threshold = threshold

    def correlations(self, samples):
        """C1(L) and C2(L) for L = -16..+16."""
        if self.split:
            c1 = sum(samples[:, n:n + LAG_COUNT] * np.conj(self.ref[n]) for n in range(HALF_LEN))
            c2 = sum(samples[:, HALF_LEN + n:HALF_LEN + n + LAG_COUNT] *
                     np.conj(self.ref[HALF_LEN + n]) for n in range(HALF_LEN))
            return c1, c2
        # One 13-tap correlator output r(s); C1(L) = r(16 + L) and C2(L) = r(32 + L), and the
        # lags +17 and +18 past the span when the edge lags are counted
        lags = LAG_COUNT + self.edge_lags
        outputs = lags + HALF_LEN
        r = sum(samples[:, n:n + outputs] * np.conj(self.ref[n]) for n in range(len(self.ref)))
        return r[:, :lags], r[:, HALF_LEN:]

    def lag_metrics(self, samples):
        """m(L) and x(L), scaled as the specification, and the window energy."""
        c1, c2 = self.correlations(samples)
        if self.lag_metric == "min":
            metric = 2 * np.minimum(abs(c1) ** 2, abs(c2) ** 2) / 256
        else:
            metric = (abs(c1) ** 2 + abs(c2) ** 2) / 256
        cross = c2 * np.conj(c1) / 256
        energy = (abs(samples) ** 2).sum(1)
        return metric, cross, energy

    def residual_hz(self, cross):
        return (np.angle(cross) - self.bias) / (2 * np.pi * self.distance) * SAMPLE_RATE

    def hit(self, lags, strong, energy, threshold=None, pair_factor=None):
        """A strong lag over the lag limit, or the strong lags that reach half the pair limit
        over the pair limit, which is pair_factor / 16 of the lag limit."""
        threshold = self.threshold if threshold is None else threshold
        pair_factor = self.pair_factor if pair_factor is None else pair_factor
        limit = energy * self.ref_energy * threshold / 2**18
        pair_limit = limit * pair_factor / 16
        counted = strong & (2 * lags >= pair_limit[:, None])
        return ((lags * strong).max(1) > limit) | ((lags * counted).sum(1) > pair_limit)

    def normalized(self, value, energy):
        return value * 256 / (energy * self.ref_energy)


def new_estimator(threshold, pair_factor, lag_metric, edge_lags):
    ref_re, ref_im, half_energy, distance, _, bias = gen_sync_table.constants()
    ref = (ref_re + 1j * ref_im)[:gen_sync_table.CORR_LEN]
    return Estimator("new", gen_sync_table.sync_body(), ref, False, 2 * half_energy, distance,
                     bias * 2 * np.pi / 2**16, threshold, pair_factor, lag_metric, edge_lags)


def release_estimator():
    bins = np.zeros(FFT_LEN, complex)
    for value, k in zip(RELEASE_VALUES, USED_BINS):
        bins[k % FFT_LEN] = value
    body = np.fft.ifft(bins) * FFT_LEN
    peak = np.max(np.abs(np.concatenate([body.real, body.imag])))
    ref = (np.floor(body.real * 7 / peak + 0.5) + 1j * np.floor(body.imag * 7 / peak + 0.5))
    energy = int(np.sum(abs(ref) ** 2))
    return Estimator("release", body, ref, True, energy, RELEASE_DISTANCE, RELEASE_BIAS,
                     RELEASE_THRESHOLD)


def windows_of(metric, cross):
    """The four lags T - 1..T + 2 of every window T = -16..+16, lags outside the span zero."""
    count = metric.shape[0]
    after = LAG_COUNT + 2 - metric.shape[1]
    padded = np.concatenate([np.zeros((count, 1)), metric, np.zeros((count, after))], 1)
    padded_cross = np.concatenate([np.zeros((count, 1)), cross, np.zeros((count, after))], 1)
    lags = np.stack([padded[:, t:t + WINDOW_LAGS] for t in range(LAG_COUNT)], 1)
    lag_cross = np.stack([padded_cross[:, t:t + WINDOW_LAGS] for t in range(LAG_COUNT)], 1)
    return lags, lag_cross


def in_guard(cross, guard):
    """Windows whose cross term lies inside the warm guard, every window without one."""
    if guard == "none":
        return np.ones(cross.shape, bool)
    return cross.real > GUARD_FACTORS[guard] * abs(cross.imag)


def search(metric, cross, choice="strong", guard="none"):
    """Peak window by S (or by M) among the windows inside the guard, its strong lags, timing,
    cross term, and whether it lies inside the guard. A window outside ranks as zero, so the
    first window stays the peak when no window is inside."""
    count = metric.shape[0]
    lags, lag_cross = windows_of(metric, cross)
    window = lags.sum(2)
    strong = 4 * lags >= window[:, :, None]
    strong_metric = (lags * strong).sum(2)
    window_cross = (lag_cross * strong).sum(2)
    inside = in_guard(window_cross, guard)
    peak = np.where(inside, window if choice == "window" else strong_metric, 0).argmax(1)
    rows = np.arange(count)
    first = strong[rows, peak].argmax(1)
    timing = np.minimum(peak - MAX_OFFSET + first, MAX_OFFSET)
    return (lags[rows, peak], strong[rows, peak], timing, window_cross[rows, peak],
            inside[rows, peak])


def cold_search(metric_passes, cross_passes, choice="window", guard=False):
    """Peak over the passes of a cold search, with its pass index, ranked by M or by S. With the
    guard a window whose cross term fails the angle test ranks as zero."""
    count = metric_passes[0].shape[0]
    rows = np.arange(count)
    best_value = np.full(count, -1.0)
    best = None
    for index, (metric, cross) in enumerate(zip(metric_passes, cross_passes)):
        lags, lag_cross = windows_of(metric, cross)
        window = lags.sum(2)
        strong = 4 * lags >= window[:, :, None]
        strong_metric = (lags * strong).sum(2)
        value = window if choice == "window" else strong_metric
        if guard:
            window_cross = (lag_cross * strong).sum(2)
            value = np.where(abs(np.angle(window_cross)) <= 0.75 * np.pi, value, 0)
        peak = value.argmax(1)
        peak_value = value[rows, peak]
        first = strong[rows, peak].argmax(1)
        found = [lags[rows, peak], strong[rows, peak],
                 np.minimum(peak - MAX_OFFSET + first, MAX_OFFSET),
                 (lag_cross[rows, peak] * strong[rows, peak]).sum(1), np.full(count, index)]
        if best is None:
            best = found
        else:
            better = peak_value > best_value
            for field, new in zip(best, found):
                field[better] = new[better]
        best_value = np.maximum(best_value, peak_value)
    return best


class Draw:
    """Data, paths, CFO and noise of a set of searches, shared by both estimators."""

    guard = "data"
    cfo_max = 20000.0

    def __init__(self, rng, count, first_lags, gains, delays, snr_db, last_delay):
        self.count = count
        self.first_lags = first_lags
        self.gains = gains
        self.delays = delays
        self.last_delay = last_delay
        self.snr_db = snr_db
        values = (rng.choice([-1, 1], (count, 4, len(USED_BINS))) +
                  1j * rng.choice([-1, 1], (count, 4, len(USED_BINS)))) / np.sqrt(2)
        self.data = np.zeros((count, 4, FFT_LEN), complex)
        self.data[:, :, [k % FFT_LEN for k in USED_BINS]] = values
        self.cfo = rng.uniform(-Draw.cfo_max, Draw.cfo_max, count)
        self.noise = (rng.standard_normal((count, WINDOW_LEN)) +
                      1j * rng.standard_normal((count, WINDOW_LEN)))

    def samples(self, estimator, noisy=True):
        """The window as received with this estimator's sync body."""
        body = np.fft.ifft(self.data, axis=2) * FFT_LEN
        data = np.concatenate([body[:, :, -CP_LEN:], body], 2).reshape(self.count, -1)
        sync = np.concatenate([estimator.body[-CP_LEN:], estimator.body])
        half = 2 * (FFT_LEN + CP_LEN)
        if Draw.guard == "silent":
            data[:, FFT_LEN + CP_LEN:half] = 0
        signal = np.concatenate([data[:, :half], np.tile(sync, (self.count, 1)),
                                 data[:, half:]], 1)
        rows = np.arange(self.count)[:, None]
        samples = np.zeros((self.count, WINDOW_LEN), complex)
        for gain, delay in zip(self.gains, self.delays):
            start = BODY_START - HALF_LEN - (self.first_lags + delay)
            samples += gain[:, None] * signal[rows, start[:, None] + np.arange(WINDOW_LEN)]
        n = np.arange(WINDOW_LEN)
        samples *= np.exp(2j * np.pi * self.cfo[:, None] / SAMPLE_RATE * n)
        if noisy:
            power = np.mean(abs(estimator.body) ** 2)
            sigma = np.sqrt(power / 10 ** (self.snr_db / 10) / 2)
            samples += sigma * self.noise
        return samples

    def inside(self, timing):
        return ((self.first_lags - timing >= -1) &
                (self.first_lags + self.last_delay - timing <= 2))


def cfo_figures(error):
    if len(error) == 0:
        return "no hits"
    return (f"rms {np.sqrt(np.mean(error ** 2)):.1f} mean {np.mean(error):+.1f} "
            f"worst {error[np.argmax(abs(error))]:+.1f} Hz")


def warm_report(name, draw, estimators, args):
    """Misses per threshold, timing, sidelobe peaks and residual CFO of single-pass searches."""
    print(f"{name}: {draw.count} searches")
    for estimator in estimators:
        guard = args.warm_guard if estimator.name == "new" else "none"
        metric, cross, energy = estimator.lag_metrics(draw.samples(estimator))
        lags, strong, timing, peak_cross, guarded = search(metric, cross, args.peak, guard)
        inside = draw.inside(timing)
        value = estimator.normalized((lags * strong).sum(1), energy)
        first_tap = draw.first_lags - timing
        taps = dict(zip(*np.unique(np.clip(first_tap, -3, 3), return_counts=True)))
        line = f"  {estimator.name}: first tap at {taps}, normalized S mean {value.mean():.4f}"
        line += f", 1st percentile {np.percentile(value, 1):.4f}"
        print(line)
        if estimator.name == "new":
            missed = [~(estimator.hit(lags, strong, energy, t, args.pair_factor) & guarded)
                      | ~inside for t in args.thresholds]
            misses = " ".join(f"{t}:{m.sum()}" for t, m in zip(args.thresholds, missed))
            print(f"    missed (no hit, or timing outside) at threshold {misses}")
        detected = estimator.hit(lags, strong, energy) & guarded
        acquired = detected & inside
        # A peak within 3 lags of the path's own timing moved by 16 is one on a +-16 sidelobe
        away = timing - (draw.first_lags + 1)
        late = abs(away - 16) <= 3
        early = abs(away + 16) <= 3
        far = (abs(away) > 3) & ~late & ~early
        print(f"    threshold {estimator.threshold}: missed {(~acquired).sum()},"
              f" peaks on the -16 sidelobe {early.sum()} (hit {(early & detected).sum()}),"
              f" on the +16 sidelobe {late.sum()} (hit {(late & detected).sum()}),"
              f" elsewhere {far.sum()} (hit {(far & detected).sum()})")
        error = estimator.residual_hz(peak_cross) - draw.cfo
        print(f"    residual CFO of acquired searches: {cfo_figures(error[acquired])}")
        if args.noise_free:
            metric, cross, energy = estimator.lag_metrics(draw.samples(estimator, noisy=False))
            lags, strong, timing, peak_cross, guarded = search(metric, cross, args.peak, guard)
            acquired = estimator.hit(lags, strong, energy) & guarded & draw.inside(timing)
            error = estimator.residual_hz(peak_cross) - draw.cfo
            print(f"    noise-free, {acquired.sum()} acquired, residual CFO:"
                  f" {cfo_figures(error[acquired])}")


def cold_report(name, draw, estimators, args):
    """Misses, wrong integer CFOs and residual CFO of a cold search per round."""
    n = np.arange(WINDOW_LEN)
    print(f"{name}: {draw.count} searches")
    for estimator in estimators:
        samples = draw.samples(estimator)
        clean = draw.samples(estimator, noisy=False)
        for round_index, hypotheses in enumerate(COLD_ROUNDS):
            line = []
            for choice in ["window", "strong"]:
                passes = [estimator.lag_metrics(samples * np.exp(-2j * np.pi * m * n / FFT_LEN))
                          for m in hypotheses]
                energy = passes[0][2]
                lags, strong, timing, peak_cross, index = cold_search(
                    [p[0] for p in passes], [p[1] for p in passes], choice,
                    args.cold_guard and estimator.name == "new")
                angle_ok = abs(np.angle(peak_cross)) <= 0.75 * np.pi
                detected = estimator.hit(lags, strong, energy) & angle_ok
                measured = (np.array(hypotheses)[index] * SUBCARRIER +
                            estimator.residual_hz(peak_cross))
                error = measured - draw.cfo
                wrong = detected & (abs(error) > SUBCARRIER / 2)
                acquired = detected & draw.inside(timing) & ~wrong
                text = f"by {choice}: missed {(~acquired & ~wrong).sum()} wrong {wrong.sum()}"
                if choice == "window":
                    text += f", CFO {cfo_figures(error[acquired])}"
                line.append(text)
            print(f"  {estimator.name}, round {round_index}: " + "; ".join(line))
            if args.noise_free and round_index == 0:
                passes = [estimator.lag_metrics(clean * np.exp(-2j * np.pi * m * n / FFT_LEN))
                          for m in hypotheses]
                lags, strong, timing, peak_cross, index = cold_search(
                    [p[0] for p in passes], [p[1] for p in passes],
                    guard=args.cold_guard and estimator.name == "new")
                acquired = (estimator.hit(lags, strong, passes[0][2]) & draw.inside(timing) &
                            (abs(np.angle(peak_cross)) <= 0.75 * np.pi))
                error = (np.array(hypotheses)[index] * SUBCARRIER +
                         estimator.residual_hz(peak_cross) - draw.cfo)
                print(f"    noise-free, round 0, {acquired.sum()} acquired, CFO:"
                      f" {cfo_figures(error[acquired])}")


def noise_alone(rng, estimators, args):
    """Hits of noise-only windows, the same windows through every estimator."""
    windows = 0
    single_over = 0
    hits = {t: 0 for t in args.thresholds}
    release_hits = 0
    for _ in range(args.noise_blocks):
        noise = rng.standard_normal((BLOCK, WINDOW_LEN)) + 1j * rng.standard_normal(
            (BLOCK, WINDOW_LEN))
        windows += BLOCK
        for estimator in estimators:
            metric, cross, energy = estimator.lag_metrics(noise)
            guard = args.warm_guard if estimator.name == "new" else "none"
            lags, strong, _, _, guarded = search(metric, cross, args.peak, guard)
            if estimator.name == "new":
                for t in args.thresholds:
                    hits[t] += (estimator.hit(lags, strong, energy, t, args.pair_factor)
                                & guarded).sum()
            else:
                release_hits += estimator.hit(lags, strong, energy).sum()
                single = estimator.normalized(metric.max(1), energy)
                single_over += (single > RELEASE_SINGLE_THRESHOLD / 1024).sum()
    print(f"noise windows {windows}: release {release_hits} at {RELEASE_THRESHOLD},"
          f" release single lag over {RELEASE_SINGLE_THRESHOLD}/1024 {single_over}")
    print("  new, hits at threshold t:", " ".join(f"{t}:{hits[t]}" for t in args.thresholds))


def cold_noise_alone(rng, estimators, args):
    n = np.arange(WINDOW_LEN)
    windows = 0
    hits = {estimator.name: 0 for estimator in estimators}
    for _ in range(args.noise_blocks):
        noise = rng.standard_normal((BLOCK, WINDOW_LEN)) + 1j * rng.standard_normal(
            (BLOCK, WINDOW_LEN))
        windows += BLOCK
        for estimator in estimators:
            passes = [estimator.lag_metrics(noise * np.exp(-2j * np.pi * m * n / FFT_LEN))
                      for m in COLD_ROUNDS[0]]
            lags, strong, _, peak_cross, _ = cold_search(
                [p[0] for p in passes], [p[1] for p in passes],
                guard=args.cold_guard and estimator.name == "new")
            angle_ok = abs(np.angle(peak_cross)) <= 0.75 * np.pi
            hits[estimator.name] += (estimator.hit(lags, strong, passes[0][2])
                                     & angle_ok).sum()
    print(f"cold noise windows {windows}, round 0, hits:", hits)


def echo_draw(rng, count, snr_db, low=0.0, high=0.5, delays=(1, 2)):
    lags = rng.integers(-MAX_OFFSET, MAX_OFFSET + 1 - max(delays), count)
    echo = rng.uniform(low, high, count) * np.exp(2j * np.pi * rng.uniform(0, 1, count))
    delay = rng.choice(np.array(delays), count)
    scale = 1 / np.sqrt(1 + abs(echo) ** 2)
    zeros = np.zeros(count, int)
    return Draw(rng, count, lags, [scale, echo * scale], [zeros, delay], snr_db, delay)


def paths_draw(rng, count, distance, phase, snr_db):
    lags = rng.integers(-MAX_OFFSET, MAX_OFFSET + 1 - distance, count)
    ones = np.ones(count)
    turn = np.exp(2j * np.pi * rng.uniform(0, 1, count)) if phase == "random" else ones
    zeros = np.zeros(count, int)
    return Draw(rng, count, lags, [ones / np.sqrt(2), turn / np.sqrt(2)],
                [zeros, zeros + distance], snr_db, distance)


def flat_draw(rng, count, snr_db):
    lags = rng.integers(-MAX_OFFSET, MAX_OFFSET + 1, count)
    zeros = np.zeros(count, int)
    return Draw(rng, count, lags, [np.ones(count)], [zeros], snr_db, 0)


def warm_cases(rng, estimators, args):
    count = args.count
    for snr_db in [8, 30]:
        warm_report(f"flat {snr_db} dB", flat_draw(rng, count, snr_db), estimators, args)
        warm_report(f"{snr_db} dB, echo 0 to 0.5 at 1 or 2", echo_draw(rng, count, snr_db),
                    estimators, args)
        warm_report(f"two equal paths 1 apart, random phase, {snr_db} dB",
                    paths_draw(rng, count, 1, "random", snr_db), estimators, args)

    for distance in [1, 2, 3]:
        for phase in ["equal", "random"]:
            warm_report(f"two equal paths {distance} apart, {phase} phase, 30 dB",
                        paths_draw(rng, count, distance, phase, 30), estimators, args)

    for distance in [1, 2, 3]:
        warm_report(f"echo 0.33 to 0.5 at {distance}, 20 dB",
                    echo_draw(rng, count, 20, 0.33, 0.5, (distance,)), estimators, args)

    # Paths at +16 and +17, the second past the span, and with a pilot in the null
    edge = count // 10
    zeros = np.zeros(edge, int)
    ones = np.ones(edge)
    warm_report("equal paths at +16 and +17, 30 dB",
                Draw(rng, edge, zeros + MAX_OFFSET, [ones / np.sqrt(2), 0.99 * ones / np.sqrt(2)],
                     [zeros, zeros + 1], 30, 1), estimators, args)
    for pilot in PILOT_BINS:
        turn = np.exp(1j * (np.pi + 2 * np.pi * pilot / FFT_LEN)) * ones
        warm_report(f"paths at +16 and +17, null on pilot {pilot}, 30 dB",
                    Draw(rng, edge, zeros + MAX_OFFSET,
                         [ones / np.sqrt(2), 0.99 * turn / np.sqrt(2)], [zeros, zeros + 1], 30, 1),
                    estimators, args)


def cold_cases(rng, estimators, args):
    for snr_db in [30, 8]:
        cold_report(f"cold, {snr_db} dB, flat", flat_draw(rng, args.count, snr_db),
                    estimators, args)
        cold_report(f"cold, {snr_db} dB, echo 0 to 0.5 at 1 or 2",
                    echo_draw(rng, args.count, snr_db), estimators, args)
        cold_report(f"cold, {snr_db} dB, two equal paths 1 apart, random phase",
                    paths_draw(rng, args.count, 1, "random", snr_db), estimators, args)
    cold_noise_alone(rng, estimators, args)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--noise-blocks", type=int, default=32, help="blocks of 50,000 windows")
    parser.add_argument("--count", type=int, default=20000, help="searches per channel case")
    parser.add_argument("--peak", choices=["strong", "window"], default="strong",
                        help="take the peak window of a single pass by S or by M")
    parser.add_argument("--cold", action="store_true", help="only the cold-search cases")
    parser.add_argument("--noise-only", action="store_true", help="only the noise-alone windows")
    parser.add_argument("--noise-free", action="store_true",
                        help="also run every channel without noise")
    parser.add_argument("--threshold", type=int, default=102, help="threshold of the new search")
    parser.add_argument("--thresholds", type=int, nargs="+",
                        default=[116, 118, 120, 122, 124, 126, 128, 130])
    parser.add_argument("--lag-metric", choices=["sum", "min"], default="min",
                        help="new search's lag metric, |C1|^2 + |C2|^2 or 2 min(|C1|^2, |C2|^2)")
    parser.add_argument("--edge-lags", type=int, choices=[0, 2], default=2,
                        help="count the lags +17 and +18 in the window sums instead of zeros")
    parser.add_argument("--guard", choices=["data", "silent"], default="silent",
                        help="the symbol before the sync symbol carries data or nothing")
    parser.add_argument("--pair-factor", type=int, default=19, help="pair limit in lag limit / 16")
    parser.add_argument("--warm-guard", choices=["none"] + list(GUARD_FACTORS), default="none",
                        help="half angle in degrees of the cross term that a warm window needs to"
                        " be a candidate (90: Re X > 0, 45: Re X > |Im X|, 27: Re X > 2 |Im X|)")
    parser.add_argument("--cold-guard", action="store_true",
                        help="a cold window whose cross term fails the angle test ranks as zero")
    parser.add_argument("--warm-cfo", type=float, default=20000.0,
                        help="CFO that a warm search meets, uniform within +- this in Hz")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    Draw.guard = args.guard
    estimators = [new_estimator(args.threshold, args.pair_factor, args.lag_metric,
                                args.edge_lags), release_estimator()]

    if args.cold:
        cold_cases(rng, estimators, args)
        return
    Draw.cfo_max = args.warm_cfo
    noise_alone(rng, estimators, args)
    if not args.noise_only:
        warm_cases(rng, estimators, args)


if __name__ == "__main__":
    main()
