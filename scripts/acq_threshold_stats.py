#!/usr/bin/env python3
"""Float model of the sync search statistics behind the recommended acquisition threshold.

Counts noise-only windows whose normalized window metric passes each threshold, against the
single-lag metric and the release threshold, and searches at 8 dB over a flat channel and at
30 dB over two equal paths that fall at or under it. The lag metric, the four-lag window and the
normalization follow the acquisition section without the truncations.
"""

import argparse
import numpy as np

import gen_sync_table

FFT_LEN = 32
HALF_LEN = 16
WINDOW_LEN = 64
MAX_OFFSET = 16
CP_LEN = 8
SAMPLE_RATE = 1.536e6
REF_ENERGY = 572
RELEASE_THRESHOLD = 113
THRESHOLDS = [104, 105, 106, 107, 108]
DATA_BINS = list(range(-12, 0)) + list(range(1, 13))
# Body start in the transmitted burst: two data symbols, then the sync prefix
BODY_START = 2 * (FFT_LEN + CP_LEN) + CP_LEN


def lag_metrics(samples, ref):
    """m(L) and x(L) for L = -16..+16, and the window energy, scaled as the specification."""
    count = samples.shape[0]
    metric = np.zeros((count, 2 * MAX_OFFSET + 1))
    cross = np.zeros((count, 2 * MAX_OFFSET + 1), complex)
    for i, lag in enumerate(range(-MAX_OFFSET, MAX_OFFSET + 1)):
        start = HALF_LEN + lag
        c1 = (samples[:, start:start + HALF_LEN] * np.conj(ref[:HALF_LEN])).sum(1)
        c2 = (samples[:, start + HALF_LEN:start + FFT_LEN] * np.conj(ref[HALF_LEN:])).sum(1)
        metric[:, i] = (abs(c1) ** 2 + abs(c2) ** 2) / 256
        cross[:, i] = c2 * np.conj(c1) / 256
    energy = (abs(samples) ** 2).sum(1)
    return metric, cross, energy


def window_metrics(metric):
    """M(T) for T = -16..+16 over the lags T - 1 to T + 2, missing lags counted as zero."""
    count = metric.shape[0]
    padded = np.concatenate([np.zeros((count, 1)), metric, np.zeros((count, 2))], 1)
    return np.stack([padded[:, t:t + 4].sum(1) for t in range(2 * MAX_OFFSET + 1)], 1)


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
    return signal * np.exp(2j * np.pi * cfo[:, None] / SAMPLE_RATE * n)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--noise-blocks", type=int, default=32, help="blocks of 50,000 windows")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    ref_re, ref_im = gen_sync_table.quantized_reference()
    ref = ref_re + 1j * ref_im

    # Noise alone
    windows = 0
    single_over = 0
    window_over = {t: 0 for t in THRESHOLDS}
    for _ in range(args.noise_blocks):
        count = 50000
        noise = rng.standard_normal((count, WINDOW_LEN)) + 1j * rng.standard_normal(
            (count, WINDOW_LEN))
        metric, _, energy = lag_metrics(noise, ref)
        peak = normalized(window_metrics(metric).max(1), energy)
        single = normalized(metric.max(1), energy)
        windows += count
        single_over += (single > RELEASE_THRESHOLD / 1024).sum()
        for t in THRESHOLDS:
            window_over[t] += (peak > t / 512).sum()
    print(f"noise windows {windows}: single over {RELEASE_THRESHOLD}/1024 {single_over}")
    for t in THRESHOLDS:
        print(f"  window over {t}/512: {window_over[t]}")

    # Flat channel at 8 dB
    count = 40000
    lags = rng.integers(-MAX_OFFSET, MAX_OFFSET + 1, count)
    signal = burst(rng, count)
    samples = np.stack([window_at(signal[i], lags[i]) for i in range(count)])
    samples = add_noise(rng, rotate(rng, samples, 20000), 8)
    metric, _, energy = lag_metrics(samples, ref)
    peak = normalized(window_metrics(metric).max(1), energy)
    print(f"flat 8 dB, CFO +-20 kHz, {count} searches",
          " ".join(f"{t}:{(peak <= t / 512).sum()}" for t in THRESHOLDS))

    # Two equal paths at 30 dB
    for distance in [2, 3]:
        for phase in ["same", "random"]:
            count = 20000
            lags = rng.integers(-MAX_OFFSET, MAX_OFFSET + 1 - distance, count)
            signal = burst(rng, count)
            turn = (np.exp(2j * np.pi * rng.uniform(0, 1, count))
                    if phase == "random" else np.ones(count))
            samples = np.stack([
                (window_at(signal[i], lags[i]) + turn[i] * window_at(signal[i], lags[i] + distance))
                / np.sqrt(2) for i in range(count)
            ])
            samples = add_noise(rng, rotate(rng, samples, 20000), 30)
            metric, _, energy = lag_metrics(samples, ref)
            windows_metric = window_metrics(metric)
            peak = normalized(windows_metric.max(1), energy)
            timing = windows_metric.argmax(1) - MAX_OFFSET
            inside = ((lags - timing) >= -1) & ((lags + distance - timing) <= 2)
            print(f"two paths {distance} apart, {phase} phase, 30 dB, CFO +-20 kHz, {count}:",
                  f"timing inside -1 to +2 {inside.sum()},",
                  " ".join(f"{t}:{(peak <= t / 512).sum()}" for t in THRESHOLDS))


if __name__ == "__main__":
    main()
