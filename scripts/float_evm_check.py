#!/usr/bin/env python3
"""EVM of the float receiver model on links drawn like those of top_evm and top_evm_div.

Writes each link's run, sample and point files in the float model's format, runs the model and
prints each link's EVM, hits and CFO error, and the EVM over all links. Every hop has a second
path of fixed gain, a random phase and a delay of one or two samples, a timing offset of -16 to
+16 samples and the link's CFO in ppm, so that it scales with the hop's frequency. With
--body release the sync symbol is the release's (+1 or -1 on every used bin), for a model that
searches with that body (--model). With --channel pilot-null every hop has the channel of
top_acq_multipath instead (a second path of 0.99 one sample late, turned to put a null on one
pilot), and the script also compares each acquired hop's EVM of data symbols 0 to 2 with that of
symbols 3 to 13 (the L1 check).
"""

import argparse
import importlib.util
import os

import numpy as np

import gen_sync_table

FFT_LEN = 32
CP_LEN = 8
SYMBOL_LEN = 40
SLOT_LEN = 640
NUM_DATA_SYMBOLS = 14
SAMPLE_RATE = 1.536e6
MAX_OFFSET = 16
DATA_BINS = [-12, -10, -9, -8, -7, -6, -5, -3, -2, -1, 1, 2, 3, 5, 6, 7, 8, 9, 10, 12]
PILOT_BINS = [-11, -4, 4, 11]
PILOT_VALUES = [1.0, 1.0, 1.0, -1.0]
USED_BINS = list(range(-12, 0)) + list(range(1, 13))
RELEASE_SYNC = [+1, +1, +1, -1, -1, +1, +1, -1, +1, -1, +1, -1,
                +1, -1, -1, +1, +1, -1, +1, +1, +1, -1, -1, +1]
QAM16_LEVELS = np.array([1.0, 3.0, -1.0, -3.0]) / np.sqrt(10.0)


def sync_bins(body):
    bins = np.zeros(FFT_LEN, complex)
    if body == "release":
        for value, k in zip(RELEASE_SYNC, USED_BINS):
            bins[k % FFT_LEN] = value
        return bins
    return gen_sync_table.sync_bins()


def hop_frequencies(seed, count):
    state = seed if seed != 0 else 1
    freqs = []
    for _ in range(count + 1):
        state ^= (state << 13) & 0xFFFFFFFF
        state ^= state >> 17
        state ^= (state << 5) & 0xFFFFFFFF
        freqs.append(((state >> 16) * 40) >> 16)
    return freqs[1:]


def symbol_wave(bins, scale):
    body = np.fft.ifft(bins) * FFT_LEN * scale
    return np.concatenate([body[-CP_LEN:], body])


def draw_link(rng, args, name, link_index):
    """Samples and sent points of one link, the slots following the drift filter of the
    timebase with every search taken as a hit at its first path."""
    antennas = args.antennas
    seed = int(rng.integers(1, 2**32))
    first_hop = int(rng.integers(0, 2**16))
    boundary = 48
    freqs = hop_frequencies(seed, args.hops)
    offsets = []
    ppm = rng.uniform(-args.cfo, args.cfo) / (2402.0e6 + 2.0e6 * 39)
    scale = args.rms / np.sqrt(len(USED_BINS))
    length = boundary + SLOT_LEN * (args.hops + 1) + 2 * MAX_OFFSET
    clean = np.zeros((antennas, length), complex)
    points = []
    base = boundary
    slot = SLOT_LEN
    drift = 0
    for h in range(args.hops):
        offset = int(rng.integers(-MAX_OFFSET, MAX_OFFSET + 1))
        mod16 = h % 2 if args.mod == "mixed" else int(args.mod == "qam16")
        waves = [symbol_wave(sync_bins(args.body), scale)]
        for d in range(NUM_DATA_SYMBOLS):
            bins = np.zeros(FFT_LEN, complex)
            for k, value in zip(PILOT_BINS, PILOT_VALUES):
                bins[k % FFT_LEN] = value
            for j, k in enumerate(DATA_BINS):
                if mod16:
                    value = complex(rng.choice(QAM16_LEVELS), rng.choice(QAM16_LEVELS))
                else:
                    value = complex(rng.choice([-1, 1]), rng.choice([-1, 1])) / np.sqrt(2.0)
                bins[k % FFT_LEN] = value
                points.append((h, d, j, value))
            waves.append(symbol_wave(bins, scale))
        wave = np.concatenate(waves)
        cfo_hz = ppm * (2402.0e6 + 2.0e6 * freqs[h])
        start = base + 40 + offset
        count = np.arange(start, start + len(wave))
        delays = []
        for antenna in range(antennas):
            carrier = np.exp(2j * np.pi * rng.uniform()) * np.exp(
                2j * np.pi * cfo_hz * count / SAMPLE_RATE)
            echo = args.echo * np.exp(2j * np.pi * rng.uniform())
            delay = int(rng.integers(1, 3))
            if args.channel == "pilot-null":
                pilot = PILOT_BINS[(h + link_index) % len(PILOT_BINS)]
                echo = 0.99 * np.exp(1j * (np.pi + 2 * np.pi * pilot / FFT_LEN))
                delay = 1
            delays.append(delay)
            clean[antenna, start:start + len(wave)] += wave * carrier
            clean[antenna, start + delay:start + delay + len(wave)] += echo * wave * carrier
        offsets.append((offset, offset + max(delays)))
        # The search reports its timing one sample after the first path, and the apply point
        # that ends this slot chooses the length of the next one
        reported = min(offset + 1, MAX_OFFSET)
        drift += (16 * reported - drift) >> 3
        base += slot
        if drift >= 8:
            slot, drift = SLOT_LEN + 1, drift - 16
        elif drift <= -8:
            slot, drift = SLOT_LEN - 1, drift + 16
        else:
            slot = SLOT_LEN
    sigma = args.rms / 10 ** (args.snr / 20) / np.sqrt(2)
    noisy = clean + sigma * (rng.standard_normal(clean.shape) + 1j * rng.standard_normal(clean.shape))
    quantized = np.clip(np.round(noisy.real), -2048, 2047) + 1j * np.clip(
        np.round(noisy.imag), -2048, 2047)

    with open(f"{name}_samples.txt", "w") as handle:
        for n in range(length):
            handle.write(" ".join(f"{int(quantized[a, n].real)} {int(quantized[a, n].imag)}"
                                  for a in range(antennas)) + "\n")
    with open(f"{name}_points.txt", "w") as handle:
        for h, d, j, value in points:
            handle.write(f"{h} {d} {j} {value.real:.9f} {value.imag:.9f}\n")
    mod16 = 1 if args.mod == "qam16" else 0
    with open(f"{name}_run.txt", "w") as handle:
        handle.write(f"link 0\nantennas {antennas}\nstart {boundary} {first_hop} {seed}\n")
        handle.write(f"config 0 {mod16} 0 2 {args.threshold} 4 256 0 4 3\n")
        handle.write(f"samples {name}_samples.txt\npoints {name}_points.txt\n")
    return ppm, freqs, offsets


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--model", default="dv/model/float/blx_float_rx.py")
    parser.add_argument("--body", choices=["new", "release"], default="new")
    parser.add_argument("--antennas", type=int, choices=[1, 2], default=1)
    parser.add_argument("--links", type=int, default=8)
    parser.add_argument("--hops", type=int, default=8)
    parser.add_argument("--snr", type=float, default=30.0)
    parser.add_argument("--echo", type=float, default=0.5)
    parser.add_argument("--cfo", type=float, default=20.0e3)
    parser.add_argument("--rms", type=float, default=300.0)
    parser.add_argument("--mod", choices=["qpsk", "qam16", "mixed"], default="qpsk")
    parser.add_argument("--threshold", type=int, required=True)
    parser.add_argument("--channel", choices=["echo", "pilot-null"], default="echo")
    parser.add_argument("--show", type=int, default=0, help="hops to list, worst L1 first")
    parser.add_argument("--seed", type=int, default=51)
    parser.add_argument("--folder", default="build/float_evm")
    args = parser.parse_args()
    os.makedirs(args.folder, exist_ok=True)
    rng = np.random.default_rng(args.seed)

    spec = importlib.util.spec_from_file_location("float_rx", args.model)
    model = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(model)

    error_power = 0.0
    signal_power = 0.0
    errors = []
    first_worse = []
    groups = {}
    symbol_ratios = []
    for link in range(args.links):
        name = os.path.join(args.folder, f"{args.body}_{args.antennas}_link{link}")
        ppm, freqs, offsets = draw_link(rng, args, name, link)
        hops, symbols = run_model(model, name)
        hops = hops[:args.hops]
        sent = {}
        for row in np.loadtxt(f"{name}_points.txt", ndmin=2):
            sent[(int(row[0]), int(row[1]), int(row[2]))] = row[3] + 1j * row[4]
        link_error = np.zeros((args.hops, NUM_DATA_SYMBOLS))
        link_signal = np.zeros((args.hops, NUM_DATA_SYMBOLS))
        for hop, symbol, equalized in symbols:
            if hop >= args.hops:
                continue
            points = np.array([sent[(hop, symbol, j)] for j in range(len(DATA_BINS))])
            link_error[hop, symbol] = np.sum(abs(equalized - points) ** 2)
            link_signal[hop, symbol] = np.sum(abs(points) ** 2)
        error_power += link_error.sum()
        signal_power += link_signal.sum()
        link_errors = []
        for h, (hit, offset, cfo) in enumerate(hops):
            # A hop counts as acquired when its timing holds both paths at -1 to +2
            first_path, last_path = offsets[h]
            if not hit or not last_path - 2 <= offset <= first_path + 1:
                continue
            error = cfo - ppm * (2402.0e6 + 2.0e6 * freqs[h])
            link_errors.append(error)
            first_worse.append((group_difference(link_error[h], link_signal[h], range(3),
                                                 range(3, NUM_DATA_SYMBOLS)),
                                error, link, h, first_path))
            symbol_ratios.append(link_error[h] / link_signal[h])
            for name, group, rest in GROUPS:
                groups.setdefault(name, []).append(
                    group_difference(link_error[h], link_signal[h], group, rest))
        errors += link_errors
        link_db = 10 * np.log10(link_error.sum() / link_signal.sum())
        print(f"link {link}: EVM {link_db:.2f} dB, acquired {len(link_errors)} of {len(hops)},"
              f" worst CFO error {max(map(abs, link_errors), default=0.0):.0f} Hz")
    errors = np.array(errors)
    print(f"all links: EVM {10 * np.log10(error_power / signal_power):.2f} dB,"
          f" CFO error of acquired hops rms {np.sqrt(np.mean(errors ** 2)):.0f} Hz,"
          f" mean {np.mean(errors):+.0f} Hz")
    differences = np.array([row[0] for row in first_worse])
    print(f"L1: symbols 0 to 2 against 3 to 13 over {len(differences)} acquired hops,"
          f" mean {differences.mean():+.2f} dB, within 2 dB {(differences <= 2).sum()},"
          f" over 1 dB {(differences > 1).sum()}, worst {differences.max():+.2f} dB")
    per_symbol = 10 * np.log10(np.mean(symbol_ratios, 0))
    print("  mean EVM of each data symbol over the acquired hops:",
          " ".join(f"{value:.2f}" for value in per_symbol), "dB")
    # The same spread between later groups of three symbols says whether the first ones are special
    for name, _, _ in GROUPS:
        values = np.array(groups[name])
        print(f"  {name}: mean {values.mean():+.2f} dB, standard deviation {values.std():.2f} dB,"
              f" within 2 dB {(values <= 2).sum()} of {len(values)}, worst {values.max():+.2f} dB")
    for difference, error, link, hop, offset in sorted(first_worse, reverse=True)[:args.show]:
        print(f"  link {link} hop {hop} offset {offset}: {difference:+.2f} dB,"
              f" CFO left {error:+.0f} Hz")


GROUPS = [("symbols 0 to 2 against 3 to 13", range(0, 3), range(3, 14)),
          ("symbols 3 to 5 against 6 to 13", range(3, 6), range(6, 14)),
          ("symbols 6 to 8 against 3 to 5 and 9 to 13", range(6, 9),
           list(range(3, 6)) + list(range(9, 14)))]


def group_difference(error, signal, group, rest):
    """EVM of a group of a hop's symbols over that of other symbols, in dB."""
    group = list(group)
    rest = list(rest)
    return 10 * np.log10((error[group].sum() / signal[group].sum()) /
                         (error[rest].sum() / signal[rest].sum()))


def run_model(model, name):
    """The float model's hops and equalized symbols for one run file, as its main() runs it."""
    run = model.read_run(f"{name}_run.txt")
    raw = np.loadtxt(run["samples"], dtype=np.int64, ndmin=2)
    samples = (raw[:, 0::2] + 1j * raw[:, 1::2]).T
    link = model.Link(samples)
    changes = sorted(run["config"])
    boundary, first_hop, seed = run["start"]
    symbols = []
    for count in range(samples.shape[1]):
        while changes and changes[0][0] == count:
            link.settings = model.Settings(*changes.pop(0)[1:])
        if count == 0:
            link.start(boundary, first_hop, seed)
        link.tick(count)
        while link.jobs:
            hop, symbol = link.jobs.pop(0)
            equalized, _ = link.process(hop, symbol)
            symbols.append(((hop.hop - first_hop) & 0xFFFF, symbol, equalized))
    hops = [(hop.hit, hop.offset, hop.cfo * model.carrier_hz(hop.freq)) for hop in link.hops]
    return hops, symbols


if __name__ == "__main__":
    main()
