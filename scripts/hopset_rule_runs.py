#!/usr/bin/env python3
"""Runs of the hop-set proposal rule on one link with drawn per-hop badness, for choosing k and the margin.

The rule is that of the hop-set section (score filter, level rule with the margin over the mean of
the proposal, floor of 20). Hops draw their frequency uniformly from all 40, and the badness of a
hop comes from the scenario, not from the RTL or the reference model. For each setting and
scenario the script prints the fewest and the most frequencies out of the proposal at any time in
a run, over the seeds.
"""

import random

CEILING = 65535
FREQS = 40
FLOOR = 20


def run(scenario, k, margin, bad_level=0x8000, good_level=0x4000, hold_time=3600, clean_hops=200,
        hops=1000, seed=0):
    rng = random.Random(seed)
    score = [0] * FREQS
    member = [True] * FREQS
    size, total, most_out = FREQS, 0, 0
    for hop in range(clean_hops + hops):
        freq = rng.randrange(FREQS)
        badness = scenario(freq, hop >= clean_hops, rng)
        old = score[freq]
        new = old + ((badness - old) >> k)
        if member[freq]:
            if new > bad_level and new * size > total + margin * size and size > FLOOR:
                member[freq] = False
                total -= old
                size -= 1
            else:
                total += new - old
        elif new < good_level:
            member[freq] = True
            total += new
            size += 1
        score[freq] = new
        most_out = max(most_out, FREQS - size)
    return most_out


def clean(rng):
    return max(0, int(rng.gauss(1000, 300)))


def uniform(level):
    return lambda freq, late, rng: max(0, int(rng.gauss(level, 3000))) if late else clean(rng)


def interferer(freqs, level=None):
    def draw(freq, late, rng):
        if late and freq in freqs:
            if level is not None:
                return max(0, min(CEILING, int(rng.gauss(level, 5000))))
            return CEILING if rng.random() < 0.6 else int(rng.gauss(40000, 8000))
        return clean(rng)
    return draw


SCENARIOS = {
    "uniform 35k": uniform(35000),
    "uniform 45k": uniform(45000),
    "uniform 60k": uniform(60000),
    "body pack off": lambda freq, late, rng: CEILING if late else clean(rng),
    "2 hit": interferer({7, 8}),
    "10 hit": interferer(set(range(10, 20))),
    "20 hit": interferer(set(range(5, 15)) | set(range(25, 35))),
    "5 at 36k": interferer(set(range(30, 35)), level=36000),
}

SETTINGS = [(3, 0x2000), (4, 0x4000), (5, 0x4000), (5, 0x5000), (6, 0x4000)]


def main():
    seeds = range(30)
    print("k  margin  hops  " + "  ".join(SCENARIOS))
    for k, margin in SETTINGS:
        for hops in (1000, 6000):
            cells = []
            for name, scenario in SCENARIOS.items():
                outs = [run(scenario, k, margin, hops=hops, seed=seed) for seed in seeds]
                cells.append(f"{min(outs)}-{max(outs)}".rjust(len(name)))
            print(f"{k}  {margin:#06x}  {hops:4d}  " + "  ".join(cells), flush=True)


if __name__ == "__main__":
    main()
