#!/usr/bin/env python3
"""Float calculation of the bin test against a tone on one data bin of a flat channel."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "dv", "model",
                                "float"))
import blx_float_ddt  # noqa: E402
import blx_float_rx as rx  # noqa: E402

DATA_SYMBOLS = 14
NULL_BINS = 8
PILOTS = 4
USED_OVER_ALL = 24 / 32
CORNER = rx.QAM16_LEVELS[-1]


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


def run(rng, snr_db, tone_db, threshold, mod16, hops, corners_only):
    """Fail flags of the tone's bin for every hop and data symbol."""
    variance = USED_OVER_ALL * 10**(-snr_db / 10)
    shape = (hops, DATA_SYMBOLS)

    # Channel estimate at the tone's bin, unit flat channel
    bin_index = rng.integers(len(rx.INTERP), size=shape)
    pilot_noise = complex_noise(rng, shape + (PILOTS,), variance)
    estimate = 1 + np.einsum("hsp,hsp->hs", rx.INTERP[bin_index], pilot_noise)

    # Received bin with the tone at a random phase per symbol
    sent = blx_float_ddt.draw_points(rng, mod16, shape)
    if corners_only:
        sent = CORNER * (np.sign(sent.real) + 1j * np.sign(sent.imag))
    tone = np.sqrt(variance * 10**(tone_db / 10)) * np.exp(2j * np.pi * rng.random(shape))
    received = sent + complex_noise(rng, shape, variance) + tone

    # Test on the zero-forcing decision, as |Y - H X|^2 > T s2 (1 + g |X|^2)
    decided = rx.decide(received / estimate, mod16)
    error_power = np.abs(received - estimate * decided)**2
    limit = threshold * noise_estimates(rng, hops, variance) * (
        1 + rx.NOISE_GAIN[bin_index] * np.abs(decided)**2)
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
            later, second = rates(run(rng, snr_db, args.tone_db, threshold, mod16, args.hops,
                                      corners))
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
