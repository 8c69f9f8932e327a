#!/usr/bin/env python3
"""Search the QPSK values of the 12 even sync bins for the equal-halves sync body.

Every sequence with the value of bin -12 fixed to 1 + j (a common phase changes nothing) is
rated by the largest part of its 16-sample body over its rms (the 4-bit reference's use of its
range), by how well its complex conjugate correlates with itself (a body that is a real
sequence turned by a fixed phase is its own image), and by the largest 13-tap correlation that a
shift of two subcarriers leaves, over every lag and a residual of up to 0.42 subcarrier, against
the quantized reference and relative to the peak. Prints the best sequences and the figures of
the one in scripts/gen_sync_table.py.
"""

import argparse
import numpy as np

import gen_sync_table

BIN_INDEX = np.array([-6, -5, -4, -3, -2, -1, 1, 2, 3, 4, 5, 6])
QPSK = np.array([1 + 1j, -1 + 1j, -1 - 1j, 1 - 1j])
HALF_LEN = 16
CORR_LEN = 13
CHUNK = 4**8


def bodies(values):
    """16-sample bodies of rows of bin values, bins 2i for i in BIN_INDEX."""
    n = np.arange(HALF_LEN)
    return values @ np.exp(2j * np.pi * np.outer(BIN_INDEX, n) / HALF_LEN)


def crest(body):
    parts = np.maximum(abs(body.real).max(1), abs(body.imag).max(1))
    return parts / np.sqrt((abs(body) ** 2).mean(1))


def image(body):
    doubled = np.concatenate([body, body], 1)
    energy = (abs(body) ** 2).sum(1)
    return np.max([abs((np.conj(doubled[:, lag:lag + HALF_LEN]) * np.conj(body)).sum(1))
                   for lag in range(HALF_LEN)], 0) / energy


def shift_correlation(body, residuals):
    parts = np.maximum(abs(body.real).max(1), abs(body.imag).max(1))[:, None]
    ref = np.floor(body.real * 7 / parts + 0.5) + 1j * np.floor(body.imag * 7 / parts + 0.5)
    ref = np.conj(ref[:, :CORR_LEN])
    peak = abs((body[:, :CORR_LEN] * ref).sum(1))
    doubled = np.concatenate([body, body], 1)
    worst = np.zeros(body.shape[0])
    for fraction in residuals:
        for shift in (2, -2):
            turned = doubled * np.exp(2j * np.pi * (shift + fraction) * np.arange(32) / 32)
            for lag in range(HALF_LEN):
                value = abs((turned[:, lag:lag + CORR_LEN] * ref).sum(1)) / peak
                worst = np.maximum(worst, value)
    return worst, (abs(ref) ** 2).sum(1)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--crest-max", type=float, default=1.3)
    parser.add_argument("--image-max", type=float, default=0.5)
    parser.add_argument("--show", type=int, default=8)
    args = parser.parse_args()
    residuals = np.linspace(-0.42, 0.42, 15)

    # Screen on the crest and the image, then rate the shift correlation
    kept = []
    for block in range(4**11 // CHUNK):
        codes = np.arange(CHUNK) + block * CHUNK
        digits = np.zeros((CHUNK, 12), int)
        for b in range(11):
            digits[:, b + 1] = (codes >> (2 * b)) & 3
        body = bodies(QPSK[digits])
        keep = crest(body) <= args.crest_max
        keep[keep] &= image(body[keep]) < args.image_max
        kept.append(digits[keep])
    digits = np.concatenate(kept)
    body = bodies(QPSK[digits])
    worst, energy = shift_correlation(body, residuals)
    order = np.lexsort((-energy, worst))
    print(f"{len(digits)} sequences with crest <= {args.crest_max} and image < {args.image_max}")
    for i in order[:args.show]:
        values = " ".join(f"{v.real:+.0f}{v.imag:+.0f}j" for v in QPSK[digits[i]])
        print(f"  {values}  crest {crest(body[i:i + 1])[0]:.3f} image {image(body[i:i + 1])[0]:.3f}"
              f" shift {worst[i]:.3f} energy {energy[i]:.0f}")

    chosen = np.array([complex(re, im) for re, im in gen_sync_table.SYNC_VALUES])[None, :]
    body = bodies(chosen)
    worst, energy = shift_correlation(body, residuals)
    print(f"gen_sync_table.py: crest {crest(body)[0]:.3f} image {image(body)[0]:.3f}"
          f" shift {worst[0]:.3f} energy {energy[0]:.0f}")


if __name__ == "__main__":
    main()
