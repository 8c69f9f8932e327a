#!/usr/bin/env python3
"""Float calculation of the bin test against a tone on one data bin of a flat channel."""

import argparse

import numpy as np

import gen_eq_tables

DATA_SYMBOLS = 14
NULL_BINS = 8
PILOTS = 4
USED_OVER_ALL = 24 / 32
POINT_POWERS = np.array([float(power) for power in gen_eq_tables.POINT_POWERS])
QPSK_LEVEL = 1 / np.sqrt(2)
QAM_LEVELS = np.array([-3, -1, 1, 3]) / np.sqrt(10)


def complex_noise(rng, shape, variance):
    return np.sqrt(variance / 2) * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape))


def noise_estimates(rng, count, variance):
    """Per-bin noise estimate s2 of each data symbol of the hop, as the noise section updates it."""
    null_power = np.sum(np.abs(complex_noise(rng, (count, DATA_SYMBOLS, NULL_BINS), variance))**2,
                        axis=2)
    estimate = np.empty_like(null_power)
    running = null_power[:, 0]
    estimate[:, 0] = running
    for symbol in range(1, DATA_SYMBOLS):
        symbols_seen = symbol + 1
        weight_shift = 1 if symbols_seen <= 3 else 2 if symbols_seen <= 7 else 3
        running = running + (null_power[:, symbol] - running) / (1 << weight_shift)
        estimate[:, symbol] = running
    return estimate / NULL_BINS


def decide(values, mod16):
    """Nearest point per component and the number of outer components."""
    if not mod16:
        return QPSK_LEVEL * (np.sign(values.real) + 1j * np.sign(values.imag)), np.ones(
            values.shape, dtype=int)
    outer_edge = 2 / np.sqrt(10)
    parts = []
    outer = np.zeros(values.shape, dtype=int)
    for component in (values.real, values.imag):
        is_outer = np.abs(component) >= outer_edge
        parts.append(np.sign(component) * np.where(is_outer, QAM_LEVELS[3], QAM_LEVELS[2]))
        outer += is_outer
    return parts[0] + 1j * parts[1], outer


def sent_points(rng, shape, mod16):
    if not mod16:
        return QPSK_LEVEL * (rng.choice([-1, 1], shape) + 1j * rng.choice([-1, 1], shape))
    return rng.choice(QAM_LEVELS, shape) + 1j * rng.choice(QAM_LEVELS, shape)


def run(rng, snr_db, tone_db, threshold, mod16, coefficients, hops, corners_only):
    """Fail flags of the tone's bin for every hop and data symbol."""
    variance = USED_OVER_ALL * 10**(-snr_db / 10)
    shape = (hops, DATA_SYMBOLS)
    noise_gain = np.sum(np.abs(coefficients)**2, axis=1)

    # Channel estimate at the tone's bin, unit flat channel
    bin_index = rng.integers(len(coefficients), size=shape)
    pilot_noise = complex_noise(rng, shape + (PILOTS,), variance)
    estimate = 1 + np.einsum("hsp,hsp->hs", coefficients[bin_index], pilot_noise)

    # Received bin with the tone at a random phase per symbol
    sent = sent_points(rng, shape, mod16)
    if corners_only:
        sent = np.sign(sent.real) * QAM_LEVELS[3] + 1j * np.sign(sent.imag) * QAM_LEVELS[3]
    tone = np.sqrt(variance * 10**(tone_db / 10)) * np.exp(2j * np.pi * rng.random(shape))
    received = sent + complex_noise(rng, shape, variance) + tone

    # Test on the zero-forcing decision, as |Y - H X|^2 > T s2 (1 + g |X|^2)
    decided, outer = decide(received / estimate, mod16)
    error_power = np.abs(received - estimate * decided)**2
    limit = threshold * noise_estimates(rng, hops, variance) * (
        1 + noise_gain[bin_index] * POINT_POWERS[outer])
    return error_power > limit


def rates(fails):
    return 100 * np.mean(fails[:, 1:]), 100 * np.mean(fails[:, 1])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--snr", type=float, nargs="+",
                        default=list(np.arange(15, 32.5, 0.5)) + [40, 60])
    parser.add_argument("--tone-db", type=float, default=20)
    parser.add_argument("--bin-shift", type=int, default=4)
    parser.add_argument("--hops", type=int, default=50000)
    parser.add_argument("--seed", type=int, default=2027)
    parser.add_argument("--target", type=float, default=99.0)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    threshold = 1 << args.bin_shift
    coefficients = gen_eq_tables.interpolation_matrix()

    print(f"tone {args.tone_db:g} dB over the per-bin noise, T = {threshold}, "
          f"{args.hops} hops per line, seed {args.seed}")
    print("SNR is over the noise of the whole sample stream, a used bin's is 1.25 dB higher")
    print("percent of symbols whose tone bin fails the test, symbols 1 to 13 / symbol 1")
    print(f"{'SNR dB':>7} {'QPSK':>15} {'16-QAM':>15} {'16-QAM corners':>15}")
    first_met = {}
    for snr_db in sorted(args.snr):
        columns = []
        for name, mod16, corners in (("QPSK", False, False), ("16-QAM", True, False),
                                     ("corners", True, True)):
            later, second = rates(run(rng, snr_db, args.tone_db, threshold, mod16, coefficients,
                                      args.hops, corners))
            columns.append(f"{later:6.2f} / {second:6.2f}")
            if later >= args.target:
                first_met.setdefault(name, snr_db)
            else:
                first_met.pop(name, None)
        print(f"{snr_db:7.1f} {columns[0]:>15} {columns[1]:>15} {columns[2]:>15}")
    for name in ("QPSK", "16-QAM", "corners"):
        met = first_met.get(name)
        print(f"{name}: {args.target:g}% on symbols 1 to 13 from "
              f"{'%g dB up' % met if met is not None else 'no SNR in the list'}")


if __name__ == "__main__":
    main()
