#!/usr/bin/env python3
"""Float model of the sync search statistics behind the acquisition threshold.

Follows the acquisition section without the truncations: lag metric, four-lag window, strong lags,
the strong-lag metric S, timing from the first strong lag and the hit test of the lag limit and
the pair limit. Counts noise-only windows that pass each threshold against the release's
single-lag test, and the misses and timings of searches over flat and two-path channels. With
--cold it runs the hypotheses of each cold round instead and compares the choices of the peak.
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
REF_ENERGY = 572
RELEASE_THRESHOLD = 113
THRESHOLDS = [120, 122, 124, 126, 128]
DATA_BINS = list(range(-12, 0)) + list(range(1, 13))
PILOT_BINS = [-11, -4, 4, 11]
# Body start in the transmitted burst: two data symbols, then the sync prefix
BODY_START = 2 * (FFT_LEN + CP_LEN) + CP_LEN
BLOCK = 50000


def lag_metrics(samples, ref):
    """m(L) and x(L) for L = -16..+16, and the window energy, scaled as the specification."""
    count = samples.shape[0]
    metric = np.zeros((count, LAG_COUNT))
    cross = np.zeros((count, LAG_COUNT), complex)
    for i, lag in enumerate(range(-MAX_OFFSET, MAX_OFFSET + 1)):
        start = HALF_LEN + lag
        c1 = (samples[:, start:start + HALF_LEN] * np.conj(ref[:HALF_LEN])).sum(1)
        c2 = (samples[:, start + HALF_LEN:start + FFT_LEN] * np.conj(ref[HALF_LEN:])).sum(1)
        metric[:, i] = (abs(c1) ** 2 + abs(c2) ** 2) / 256
        cross[:, i] = c2 * np.conj(c1) / 256
    energy = (abs(samples) ** 2).sum(1)
    return metric, cross, energy


def search(metric, cross, choice="strong"):
    """Peak window by S (or by M), its strong lags, timing and cross term, over T = -16..+16."""
    count = metric.shape[0]
    padded = np.concatenate([np.zeros((count, 1)), metric, np.zeros((count, 2))], 1)
    padded_cross = np.concatenate([np.zeros((count, 1)), cross, np.zeros((count, 2))], 1)
    lags = np.stack([padded[:, t:t + WINDOW_LAGS] for t in range(LAG_COUNT)], 1)
    lag_cross = np.stack([padded_cross[:, t:t + WINDOW_LAGS] for t in range(LAG_COUNT)], 1)
    window = lags.sum(2)
    strong = 4 * lags >= window[:, :, None]
    strong_metric = (lags * strong).sum(2)
    peak = (window if choice == "window" else strong_metric).argmax(1)
    rows = np.arange(count)
    first = strong[rows, peak].argmax(1)
    timing = np.minimum(peak - MAX_OFFSET + first, MAX_OFFSET)
    peak_cross = (lag_cross[rows, peak] * strong[rows, peak]).sum(1)
    return lags[rows, peak], strong[rows, peak], timing, peak_cross


def cold_search(metric_passes, cross_passes, choice):
    """Peak over the passes of a cold search, with its pass, by S, by M or by S gated on X.

    The gate admits a window only when Re X + |Im X| >= 0, which is |angle X| <= 3/4 half turn.
    """
    count = metric_passes[0].shape[0]
    rows = np.arange(count)
    best_value = np.full(count, -1.0)
    best = None
    for index, (metric, cross) in enumerate(zip(metric_passes, cross_passes)):
        padded = np.concatenate([np.zeros((count, 1)), metric, np.zeros((count, 2))], 1)
        padded_cross = np.concatenate([np.zeros((count, 1)), cross, np.zeros((count, 2))], 1)
        lags = np.stack([padded[:, t:t + WINDOW_LAGS] for t in range(LAG_COUNT)], 1)
        lag_cross = np.stack([padded_cross[:, t:t + WINDOW_LAGS] for t in range(LAG_COUNT)], 1)
        window = lags.sum(2)
        strong = 4 * lags >= window[:, :, None]
        strong_metric = (lags * strong).sum(2)
        window_cross = (lag_cross * strong).sum(2)
        if choice == "window":
            value = window
        elif choice == "gate":
            value = np.where(window_cross.real + abs(window_cross.imag) >= 0, strong_metric, -1.0)
        else:
            value = strong_metric
        peak = value.argmax(1)
        peak_value = value[rows, peak]
        first = strong[rows, peak].argmax(1)
        found = (lags[rows, peak], strong[rows, peak],
                 np.minimum(peak - MAX_OFFSET + first, MAX_OFFSET), window_cross[rows, peak],
                 np.full(count, index), peak_value >= 0)
        if best is None:
            best = list(found)
        else:
            better = peak_value > best_value
            for field, new in zip(best, found):
                field[better] = new[better]
        best_value = np.maximum(best_value, peak_value)
    return best


COLD_ROUNDS = [[0, -1, 1], [-2, 2, 0], [-1, 1, -2]]


def cold_report(name, rng, ref, count, first_lags, gains, delays, snr_db, last_delay):
    """Misses and wrong integer CFOs of a cold search per round, for each choice of the peak."""
    samples = channel(rng, count, first_lags, gains, delays)
    samples, cfo = rotate(rng, samples, 20000)
    samples = add_noise(rng, samples, snr_db)
    n = np.arange(WINDOW_LEN)
    for round_index, hypotheses in enumerate(COLD_ROUNDS):
        passes = [lag_metrics(samples * np.exp(-2j * np.pi * m * n / FFT_LEN), ref)
                  for m in hypotheses]
        energy = passes[0][2]
        line = []
        for choice in ["strong", "window", "gate"]:
            lags, strong, timing, peak_cross, index, found = cold_search(
                [p[0] for p in passes], [p[1] for p in passes], choice)
            angle_ok = abs(np.angle(peak_cross)) <= 0.75 * np.pi
            detected = found & hit(lags, strong, energy, 124) & angle_ok
            first_tap = first_lags - timing
            inside = (first_tap >= -1) & (first_lags + last_delay - timing <= 2)
            # Total CFO of the hit, hypothesis plus the cross term's angle over D
            measured = (np.array(hypotheses)[index] * SAMPLE_RATE / FFT_LEN +
                        np.angle(peak_cross) / (2 * np.pi * 13.9849) * SAMPLE_RATE)
            wrong = detected & (abs(measured - cfo) > SAMPLE_RATE / FFT_LEN / 2)
            missed = ~detected | ~inside
            line.append(f"{choice} missed {(missed & ~wrong).sum()} wrong {wrong.sum()}")
        print(f"{name}, round {round_index}: " + ", ".join(line))


def hit(lags, strong, energy, threshold, pair_factor=19):
    """Largest lag over the lag limit, or the strong lags that reach half the pair limit over it.

    The pair limit is pair_factor / 16 of the lag limit.
    """
    limit = energy * REF_ENERGY * threshold / 2**18
    pair_limit = limit * pair_factor / 16
    counted = strong & (2 * lags >= pair_limit[:, None])
    return ((lags * strong).max(1) > limit) | ((lags * counted).sum(1) > pair_limit)


def normalized(value, energy):
    return value * 256 / (energy * REF_ENERGY)


def burst(rng, count):
    """Two random QPSK data symbols, the sync symbol and two more data symbols, with prefixes."""
    bins = np.zeros((count, 4, FFT_LEN), complex)
    columns = [k % FFT_LEN for k in DATA_BINS]
    values = rng.choice([-1, 1], (count, 4, len(DATA_BINS))) + 1j * rng.choice(
        [-1, 1], (count, 4, len(DATA_BINS)))
    bins[:, :, columns] = values / np.sqrt(2)
    body = np.fft.ifft(bins, axis=2) * FFT_LEN
    data = np.concatenate([body[:, :, -CP_LEN:], body], 2).reshape(count, -1)
    sync_body = gen_sync_table.sync_body()
    sync = np.concatenate([sync_body[-CP_LEN:], sync_body])
    half = 2 * (FFT_LEN + CP_LEN)
    return np.concatenate([data[:, :half], np.tile(sync, (count, 1)), data[:, half:]], 1)


def window_at(signal, lag):
    start = BODY_START - HALF_LEN - lag
    return signal[start:start + WINDOW_LEN]


def add_noise(rng, signal, snr_db):
    power = np.mean(abs(gen_sync_table.sync_body()) ** 2)
    sigma = np.sqrt(power / 10 ** (snr_db / 10) / 2)
    return signal + sigma * (rng.standard_normal(signal.shape) +
                             1j * rng.standard_normal(signal.shape))


def rotate(rng, signal, cfo_max):
    cfo = rng.uniform(-cfo_max, cfo_max, signal.shape[0])
    n = np.arange(WINDOW_LEN)
    return signal * np.exp(2j * np.pi * cfo[:, None] / SAMPLE_RATE * n), cfo


def channel(rng, count, first_lags, gains, delays):
    """Paths at first_lags + delay with complex gains, one row per search."""
    signal = burst(rng, count)
    samples = np.zeros((count, WINDOW_LEN), complex)
    for gain, delay in zip(gains, delays):
        samples += gain[:, None] * np.stack(
            [window_at(signal[i], first_lags[i] + delay[i]) for i in range(count)])
    return samples


def report(name, rng, ref, count, first_lags, gains, delays, snr_db, last_delay, pair_factor,
           choice):
    samples = channel(rng, count, first_lags, gains, delays)
    samples, cfo = rotate(rng, samples, 20000)
    samples = add_noise(rng, samples, snr_db)
    metric, cross, energy = lag_metrics(samples, ref)
    lags, strong, timing, peak_cross = search(metric, cross, choice)
    value = normalized((lags * strong).sum(1), energy)
    first_tap = first_lags - timing
    last_tap = first_lags + last_delay - timing
    inside = (first_tap >= -1) & (last_tap <= 2)
    # CFO left by the cross term over D = 13.98 samples
    residual = np.angle(peak_cross) / (2 * np.pi * 13.9849) * SAMPLE_RATE - cfo
    print(f"{name}: {count} searches, first tap at", dict(zip(*np.unique(first_tap,
                                                                        return_counts=True))),
          f"timing outside {(~inside).sum()}, normalized S mean {value.mean():.4f},",
          f"1st percentile {np.percentile(value, 1):.4f},",
          f"CFO error 99th percentile {np.percentile(abs(residual), 99):.0f} Hz")
    print("  missed (no hit, or timing outside):", " ".join(
        f"{t}:{(~hit(lags, strong, energy, t, pair_factor) | ~inside).sum()}" for t in THRESHOLDS))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--noise-blocks", type=int, default=32, help="blocks of 50,000 windows")
    parser.add_argument("--count", type=int, default=20000, help="searches per channel case")
    parser.add_argument("--peak", choices=["strong", "window"], default="strong",
                        help="take the peak window of a single pass by S or by M")
    parser.add_argument("--cold", action="store_true", help="only the cold-search cases")
    parser.add_argument("--pair-factor", type=int, default=19, help="pair limit in lag limit / 16")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    ref_re, ref_im = gen_sync_table.quantized_reference()
    ref = ref_re + 1j * ref_im

    if args.cold:
        cold_cases(rng, ref, args.count, args.noise_blocks)
        return

    # Noise alone
    windows = 0
    single_over = 0
    strong_over = {t: 0 for t in THRESHOLDS}
    for _ in range(args.noise_blocks):
        noise = rng.standard_normal((BLOCK, WINDOW_LEN)) + 1j * rng.standard_normal(
            (BLOCK, WINDOW_LEN))
        metric, cross, energy = lag_metrics(noise, ref)
        lags, strong, _, _ = search(metric, cross, args.peak)
        single = normalized(metric.max(1), energy)
        windows += BLOCK
        single_over += (single > RELEASE_THRESHOLD / 1024).sum()
        for t in THRESHOLDS:
            strong_over[t] += hit(lags, strong, energy, t, args.pair_factor).sum()
    print(f"noise windows {windows}: single lag over {RELEASE_THRESHOLD}/1024 {single_over}")
    print("  hits at threshold t:", " ".join(f"{t}:{strong_over[t]}" for t in THRESHOLDS))

    count = args.count
    ones = np.ones(count)
    zeros = np.zeros(count, int)
    full_span = rng.integers(-MAX_OFFSET, MAX_OFFSET + 1, count)
    report("flat 8 dB", rng, ref, count, full_span, [ones], [zeros], 8, 0, args.pair_factor,
           args.peak)

    # Testbench default echo: up to 0.5, one or two samples late
    lags = rng.integers(-MAX_OFFSET, MAX_OFFSET - 1, count)
    echo = rng.uniform(0, 0.5, count) * np.exp(2j * np.pi * rng.uniform(0, 1, count))
    delay = rng.integers(1, 3, count)
    scale = 1 / np.sqrt(1 + abs(echo) ** 2)
    report("8 dB, echo 0 to 0.5 at 1 or 2", rng, ref, count, lags, [scale, echo * scale],
           [zeros, delay], 8, delay, args.pair_factor, args.peak)

    for distance in [1, 2, 3]:
        for phase in ["equal", "random"]:
            lags = rng.integers(-MAX_OFFSET, MAX_OFFSET + 1 - distance, count)
            turn = (np.exp(2j * np.pi * rng.uniform(0, 1, count))
                    if phase == "random" else ones)
            report(f"two paths {distance} apart, {phase} phase, 30 dB", rng, ref, count, lags,
                   [ones / np.sqrt(2), turn / np.sqrt(2)], [zeros, zeros + distance], 30,
                   distance, args.pair_factor, args.peak)

    for distance in [1, 2, 3]:
        lags = rng.integers(-MAX_OFFSET, MAX_OFFSET + 1 - distance, count)
        echo = rng.uniform(0.33, 0.5, count) * np.exp(2j * np.pi * rng.uniform(0, 1, count))
        scale = 1 / np.sqrt(1 + abs(echo) ** 2)
        report(f"echo 0.33 to 0.5 at {distance}, 20 dB", rng, ref, count, lags,
               [scale, echo * scale], [zeros, zeros + distance], 20, distance, args.pair_factor,
               args.peak)

    # Paths at +16 and +17, the second past the span
    lags = zeros + MAX_OFFSET
    report("equal paths at +16 and +17, 30 dB", rng, ref, count // 10, lags[:count // 10],
           [ones[:count // 10] / np.sqrt(2), ones[:count // 10] * 0.99 / np.sqrt(2)],
           [zeros[:count // 10], zeros[:count // 10] + 1], 30, 1, args.pair_factor, args.peak)

    # The same with the second path turned to put a null on one pilot (-11, -4, 4 or 11)
    edge = count // 10
    for pilot in PILOT_BINS:
        turn = np.exp(1j * (np.pi + 2 * np.pi * pilot / FFT_LEN)) * np.ones(edge)
        report(f"paths at +16 and +17, null on pilot {pilot}, 30 dB", rng, ref, edge,
               zeros[:edge] + MAX_OFFSET, [ones[:edge] / np.sqrt(2), 0.99 * turn / np.sqrt(2)],
               [zeros[:edge], zeros[:edge] + 1], 30, 1, args.pair_factor, args.peak)


def cold_cases(rng, ref, count, noise_blocks):
    """Cold searches over an echo, and noise alone through the three passes of round 0."""
    zeros = np.zeros(count, int)
    for snr_db in [30, 8]:
        lags = rng.integers(-MAX_OFFSET, MAX_OFFSET - 1, count)
        echo = rng.uniform(0, 0.5, count) * np.exp(2j * np.pi * rng.uniform(0, 1, count))
        delay = rng.integers(1, 3, count)
        scale = 1 / np.sqrt(1 + abs(echo) ** 2)
        cold_report(f"cold, {snr_db} dB, echo 0 to 0.5 at 1 or 2", rng, ref, count, lags,
                    [scale, echo * scale], [zeros, delay], snr_db, delay)
    windows = 0
    hits = {choice: 0 for choice in ["strong", "window", "gate"]}
    n = np.arange(WINDOW_LEN)
    for _ in range(noise_blocks):
        noise = rng.standard_normal((BLOCK, WINDOW_LEN)) + 1j * rng.standard_normal(
            (BLOCK, WINDOW_LEN))
        passes = [lag_metrics(noise * np.exp(-2j * np.pi * m * n / FFT_LEN), ref)
                  for m in COLD_ROUNDS[0]]
        windows += BLOCK
        for choice in hits:
            lags, strong, _, peak_cross, _, found = cold_search(
                [p[0] for p in passes], [p[1] for p in passes], choice)
            angle_ok = abs(np.angle(peak_cross)) <= 0.75 * np.pi
            hits[choice] += (found & hit(lags, strong, passes[0][2], 124) & angle_ok).sum()
    print(f"cold noise windows {windows}, hits:", hits)


if __name__ == "__main__":
    main()
