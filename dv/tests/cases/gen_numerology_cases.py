#!/usr/bin/env python3
"""Writes hop_gen.txt and timebase.txt from the numerology section's rules."""
import random
from pathlib import Path

HERE = Path(__file__).resolve().parent
MASK = 0xFFFFFFFF


def step(state):
    state ^= (state << 13) & MASK
    state ^= state >> 17
    state ^= (state << 5) & MASK
    return state & MASK


def freq(state):
    return ((state >> 16) * 40) >> 16


def hop_cases(out):
    # seed, then the frequencies of the first 20 hops after start
    for seed in [0, 1, 2, 0x12345678, 0xFFFFFFFF, 0xDEADBEEF, 7, 0x80000000]:
        state = seed if seed else 1
        freqs = []
        for _ in range(20):
            state = step(state)
            freqs.append(freq(state))
        out.write(f"{seed:08x} " + " ".join(str(f) for f in freqs) + "\n")


def wrap10(value):
    value &= 0x3FF
    return value - 0x400 if value & 0x200 else value


def timebase_cases(out):
    # per hop: hit offset, then the slot length and apply position that follow
    rng = random.Random(11)
    for case in range(6):
        drift, length = 0, 640
        rows = []
        for hop in range(40):
            hit = rng.random() > 0.1
            offset = rng.randint(-16, 16) if case else 16 - (hop % 2) * 32
            used = offset if hit else 0
            if hit:
                drift = wrap10(drift + ((16 * offset - drift) >> 3))
            apply_pos = max(length - 1, 639 + used)
            if drift >= 8:
                next_length, drift = 641, drift - 16
            elif drift <= -8:
                next_length, drift = 639, drift + 16
            else:
                next_length = 640
            rows.append(f"{int(hit)} {offset} {length} {apply_pos}")
            length = next_length
        out.write(" ".join(rows) + "\n")


with open(HERE / "hop_gen.txt", "w") as f:
    hop_cases(f)
with open(HERE / "timebase.txt", "w") as f:
    timebase_cases(f)
