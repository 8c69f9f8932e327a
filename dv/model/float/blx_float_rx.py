#!/usr/bin/env python3
"""Double-precision model of the receiver's algorithms for one link of one or two antennas.

Usage: blx_float_rx.py RUN_FILE RESULT_FILE

The run file names the link, its antennas, the start arguments, the settings changes (by sample
index), the sample file (one line per sample count: I and Q of antenna A, then of antenna B) and
the file of sent constellation points ("hop symbol bin re im ..." per line). A settings change
may end with the erasure enable and its bin and burst shifts. Both antennas share the slot base.
The result file gets the EVM of the equalized data bins against the sent points, its error and
signal power and the number of points compared, the symbol and hit counts, one line per hop, the
erasure counts, and one line per symbol that has an erased bin ("erased hop symbol burst bits",
bit j for data bin j).
"""

import sys

import numpy as np

SAMPLE_RATE = 1.536e6
FFT_LEN = 32
SYMBOL_LEN = 40
SLOT_LEN = 640
NUM_DATA_SYMBOLS = 14
SYNC_WIN_FIRST = 32
SYNC_WIN_LAST = 95
DATA0_LAST = 119
MAX_OFFSET = 16
WINDOW_BEFORE = 1
WINDOW_LAGS = 4
PAIR_FACTOR = 19.0 / 16.0
NOISE_FLOOR = 64.0
STEP_MAGNITUDE_MIN = 4096.0
STEADY_COS = np.cos(np.radians(3.0))

DATA_BINS = np.array([-12, -10, -9, -8, -7, -6, -5, -3, -2, -1, 1, 2, 3, 5, 6, 7, 8, 9, 10, 12])
PILOT_BINS = np.array([-11, -4, 4, 11])
PILOT_VALUES = np.array([1.0, 1.0, 1.0, -1.0])
NULL_BINS = np.array([-16, -15, -14, -13, 0, 13, 14, 15])
SYNC_BINS = [-12, -10, -8, -6, -4, -2, 2, 4, 6, 8, 10, 12]
SYNC_VALUES = [1 + 1j, 1 - 1j, -1 + 1j, 1 - 1j, -1 + 1j, -1 + 1j,
               1 + 1j, -1 + 1j, 1 + 1j, 1 + 1j, 1 - 1j, 1 + 1j]
HALF_LEN = 16
CORR_LEN = 13
EDGE_LAGS = 2
COLD_ORDER = [0, -1, 1, -2, 2]


def carrier_hz(freq):
    return 2402.0e6 + 2.0e6 * freq


def wrap_turn(value):
    return (value + 0.5) % 1.0 - 0.5


def sync_body():
    n = np.arange(FFT_LEN)
    body = np.zeros(FFT_LEN, dtype=complex)
    for value, k in zip(SYNC_VALUES, SYNC_BINS):
        body += value * np.exp(2j * np.pi * k * n / FFT_LEN)
    peak = max(np.abs(body.real).max(), np.abs(body.imag).max())
    return body * 7.0 / peak


def round_half_up(value):
    return np.floor(value + 0.5)


def half_distance(body, reference):
    """Distance between the weight centroids of the two half correlations."""
    index = np.arange(CORR_LEN)
    first = np.real(body[:CORR_LEN] * np.conj(reference[:CORR_LEN]))
    second = np.real(body[HALF_LEN:HALF_LEN + CORR_LEN] * np.conj(reference[:CORR_LEN]))
    return HALF_LEN + np.sum(index * second) / np.sum(second) - np.sum(index * first) / np.sum(first)


def reference_angle(body, reference):
    """Angle of the second half correlation against the first at zero CFO, in turns."""
    first = np.sum(body[:CORR_LEN] * np.conj(reference[:CORR_LEN]))
    second = np.sum(body[HALF_LEN:HALF_LEN + CORR_LEN] * np.conj(reference[:CORR_LEN]))
    return np.angle(second * np.conj(first)) / (2 * np.pi)


def interpolation_matrix():
    delays = np.arange(1, 5)
    pilot_matrix = np.exp(-2j * np.pi * np.outer(PILOT_BINS, delays) / FFT_LEN)
    data_matrix = np.exp(-2j * np.pi * np.outer(DATA_BINS, delays) / FFT_LEN)
    return data_matrix @ np.linalg.inv(pilot_matrix)


# The engines correlate with the 4-bit table, so we do too
BODY = sync_body()
REFERENCE = (round_half_up(BODY.real) + 1j * round_half_up(BODY.imag))[:CORR_LEN]
REFERENCE_ENERGY = 2.0 * float(np.sum(np.abs(REFERENCE) ** 2))
HALF_DISTANCE = half_distance(BODY, REFERENCE)
REFERENCE_ANGLE = reference_angle(BODY, REFERENCE)
INTERP = interpolation_matrix()

# Erasure: noise gain of the interpolation per data bin, decision levels, and the burst run after
# which a symbol is taken as a new noise level
NOISE_GAIN = np.sum(np.abs(INTERP) ** 2, axis=1)
QPSK_LEVELS = np.array([-1.0, 1.0]) / np.sqrt(2.0)
QAM16_LEVELS = np.array([-3.0, -1.0, 1.0, 3.0]) / np.sqrt(10.0)
BURST_RUN_LIMIT = 3


class HopGenerator:
    def __init__(self, seed):
        self.state = seed if seed != 0 else 1

    def step(self):
        state = self.state
        state ^= (state << 13) & 0xFFFFFFFF
        state ^= state >> 17
        state ^= (state << 5) & 0xFFFFFFFF
        self.state = state

    def freq(self):
        return ((self.state >> 16) * 40) >> 16


class Settings:
    def __init__(self, mod16=0, smooth_en=0, smooth_shift=2, threshold=64, miss_limit=4,
                 gain=256, erase_en=0, erase_bin_shift=4, erase_burst_shift=3):
        self.erase_en = erase_en
        self.erase_bin_shift = erase_bin_shift
        self.erase_burst_shift = erase_burst_shift
        self.mod16 = mod16
        self.smooth_en = smooth_en
        self.smooth_shift = smooth_shift
        self.threshold = threshold
        self.miss_limit = miss_limit
        self.gain = gain


class Hop:
    def __init__(self, hop, freq, base, cold, cold_round, settings):
        self.hop = hop
        self.freq = freq
        self.base = base
        self.cold = cold
        self.cold_round = cold_round
        self.settings = settings
        self.outcome_known = False
        self.hit = False
        self.offset = 0
        self.cfo = 0.0


def search(windows, hop, carried_cfo):
    """Both sync halves correlated with the same 13 taps at the 33 lags of one or three passes.
    The lag metric is twice the smaller of the two halves' powers summed over antennas. In every
    window of the four lags T - 1 to T + 2 the lags that hold a quarter of the window's metric
    are strong. A warm search takes the window with the largest sum of strong lags, and a cold
    one the window with the largest sum of all four lags over every pass. The lags +17 and +18
    count in the last windows. The timing puts the first strong lag at -1 (at most +16), and the
    cross term takes the strong lags. It hits when
    a strong lag passes the single-lag limit or the strong lags over half the pair limit
    together pass the pair limit."""
    gain = hop.settings.gain / 256.0
    index = np.arange(windows.shape[1])
    passes = [COLD_ORDER[(3 * (hop.cold_round if hop.cold_round <= 2 else 0) + p) % 5]
              for p in range(3)] if hop.cold else [0]
    lags = np.arange(-MAX_OFFSET, MAX_OFFSET + 1)
    computed = np.arange(-MAX_OFFSET, MAX_OFFSET + EDGE_LAGS + 1)
    peak = (-1.0, 0, 0, 0.0, None)
    peak_rank = -1.0
    energy = None
    for hypothesis in passes:
        step = hypothesis / 32.0 if hop.cold else carried_cfo * carrier_hz(hop.freq) / SAMPLE_RATE
        samples = windows * gain * np.exp(-2j * np.pi * step * index)
        if energy is None:
            energy = float(np.sum(np.abs(samples) ** 2))
        lag_metric = np.zeros(len(lags) + WINDOW_LAGS)
        lag_cross = np.zeros(len(lags) + WINDOW_LAGS, dtype=complex)
        for i, lag in enumerate(computed):
            first = samples[:, 16 + lag:16 + CORR_LEN + lag] @ np.conj(REFERENCE)
            second = samples[:, 32 + lag:32 + CORR_LEN + lag] @ np.conj(REFERENCE)
            lag_metric[i + WINDOW_BEFORE] = 2.0 * min(float(np.sum(np.abs(first) ** 2)),
                                                      float(np.sum(np.abs(second) ** 2)))
            lag_cross[i + WINDOW_BEFORE] = np.sum(second * np.conj(first))
        # Lag -17 and lags past +18 stay zero
        for i, start in enumerate(lags):
            window = lag_metric[i:i + WINDOW_LAGS]
            strong = 4.0 * window >= np.sum(window)
            metric = float(np.sum(window[strong]))
            rank = float(np.sum(window)) if hop.cold else metric
            if rank > peak_rank:
                peak_rank = rank
                timing = min(int(start) + int(np.argmax(strong)), MAX_OFFSET)
                cross = np.sum(lag_cross[i:i + WINDOW_LAGS][strong])
                peak = (metric, timing, hypothesis, cross, window[strong])
    metric, timing, hypothesis, cross, strong_lags = peak
    angle = np.angle(cross) / (2 * np.pi)
    lag_limit = energy * REFERENCE_ENERGY * hop.settings.threshold / 1024.0
    pair_limit = lag_limit * PAIR_FACTOR
    counted = strong_lags[2.0 * strong_lags >= pair_limit]
    hit = bool(np.any(strong_lags > lag_limit)) or float(np.sum(counted)) > pair_limit
    if hop.cold and abs(angle) > 0.375:
        hit = False
    residual = (angle - REFERENCE_ANGLE) / HALF_DISTANCE
    if hop.cold:
        cfo = (hypothesis / 32.0 + residual) * SAMPLE_RATE / carrier_hz(hop.freq)
    else:
        cfo = carried_cfo + residual * SAMPLE_RATE / carrier_hz(hop.freq)
    return hit, timing if hit else 0, cfo


class Link:
    """Timebase, search, tracking and equalizer of one link, all in double precision."""

    def __init__(self, samples):
        self.samples = samples
        self.settings = Settings()
        self.carried_cfo = 0.0
        self.jobs = []
        self.hops = []
        self.running = False
        # tracking
        self.cfo = 0.0
        self.shift = 0
        self.prev_shift = 0
        self.vote = 0
        self.vote_count = 0
        self.phase_error = 0.0
        self.kick = 0.0
        self.loop_freq = 0.0
        self.anchor = (0.0, 0, 0.0)
        self.last_hop = None
        # estimator, per antenna
        antennas = samples.shape[0]
        self.noise = np.zeros(antennas)
        self.noise_count = np.zeros(antennas, dtype=int)
        self.carried = np.zeros(antennas)
        self.burst_run = np.zeros(antennas, dtype=int)
        self.seeded = np.zeros(antennas, dtype=bool)
        self.erased = np.zeros(20, dtype=bool)
        self.burst = False
        self.reference = np.zeros((antennas, 4), dtype=complex)
        self.previous = np.zeros((antennas, 4), dtype=complex)
        # common phase step of the last job
        self.step = 1.0 + 0.0j
        self.step_valid = False
        self.step_steady = False
        self.step_symbol = 0
        self.step_burst = False

    def start(self, boundary, hop, seed):
        self.running = True
        self.generator = HopGenerator(seed)
        self.generator.step()
        self.hop_counter = hop
        self.base = boundary
        self.slot_len = SLOT_LEN
        self.drift = 0
        self.cold_mode = True
        self.misses = 0
        self.position = -(1 << 30)
        self.current = Hop(hop, self.generator.freq(), boundary, True, 0, self.settings)
        self.data_closed = 0

    def apply(self):
        ended = self.current
        next_round = (ended.cold_round + 1) % 3 if ended.cold else 0
        self.hop_counter = (self.hop_counter + 1) & 0xFFFF
        self.generator.step()
        self.base += self.slot_len
        self.position -= self.slot_len
        self.current = Hop(self.hop_counter, self.generator.freq(), self.base, self.cold_mode,
                           next_round if self.cold_mode else 0, self.settings)
        self.data_closed = 0
        if self.drift >= 8:
            self.slot_len, self.drift = SLOT_LEN + 1, self.drift - 16
        elif self.drift <= -8:
            self.slot_len, self.drift = SLOT_LEN - 1, self.drift + 16
        else:
            self.slot_len = SLOT_LEN

    def take_result(self, hit, offset, cfo):
        hop = self.current
        hop.outcome_known = True
        hop.hit = hit
        hop.offset = offset
        hop.cfo = cfo if hit else self.carried_cfo
        if hit:
            self.carried_cfo = cfo
            self.misses = 0
            self.drift += (16 * offset - self.drift) >> 3
            self.cold_mode = False
        elif not hop.cold:
            self.misses += 1
            if hop.settings.miss_limit and self.misses >= hop.settings.miss_limit:
                self.cold_mode = True
                self.misses = 0
        self.hops.append(hop)

    def reach(self, pos):
        self.position = pos
        hop = self.current
        if pos == SYNC_WIN_LAST:
            first = hop.base + SYNC_WIN_FIRST
            self.take_result(*search(self.samples[:, first:first + 64], hop, self.carried_cfo))
        while (hop.outcome_known and self.data_closed < NUM_DATA_SYMBOLS
               and DATA0_LAST + SYMBOL_LEN * self.data_closed + hop.offset <= pos):
            self.jobs.append((hop, self.data_closed))
            self.data_closed += 1
        apply_pos = max(self.slot_len - 1, SLOT_LEN - 1 + hop.offset)
        if hop.outcome_known and self.data_closed == NUM_DATA_SYMBOLS and pos >= apply_pos:
            self.apply()

    def tick(self, count):
        if not self.running:
            return
        lowest = count - self.base
        if lowest < 0:
            self.position = lowest
            return
        self.position = max(self.position, -1)
        while self.running and self.position < count - self.base:
            self.reach(self.position + 1)

    def cp_vote(self, heads, tails):
        center = min(self.shift, 0)
        penalty = []
        energy = []
        for window in range(3):
            pairs = range(center + 2 + window, center + 8 + window)
            corr = sum(np.sum(heads[:, j] * np.conj(tails[:, j])) for j in pairs)
            total = sum(np.sum(np.abs(heads[:, j]) ** 2 + np.abs(tails[:, j]) ** 2) for j in pairs)
            penalty.append(total / 2.0 - abs(corr))
            energy.append(total)
        margin = energy[1] / 16.0
        vote = 0
        if penalty[0] - penalty[2] > margin and self.shift < 1:
            vote = 1
        elif penalty[2] - penalty[0] > margin and self.shift > -2:
            vote = -1
        if vote == 0:
            self.vote, self.vote_count = 0, 0
        elif vote == self.vote:
            self.vote_count += 1
        else:
            self.vote, self.vote_count = vote, 1
        if self.vote_count == 3:
            self.shift += self.vote
            self.vote_count = 0

    def process(self, hop, symbol):
        """One data job: tracking terms, FFT, estimation and MMSE. Returns the 20 equalized bins."""
        job = self.front_end(hop, symbol)
        pilots, follows, rho = self.pilot_stage(job)
        self.step_stage(job, follows, rho)
        channel = pilots @ INTERP.T
        data = job.spectrum[:, DATA_BINS % FFT_LEN]
        return self.equalize(job, channel, data)

    def front_end(self, hop, symbol):
        """NCO, FFT of the window, burst test, noise update and fine timing of one job."""
        job = Job()
        job.symbol = symbol
        job.first = first = self.last_hop is not hop
        self.last_hop = hop
        if first:
            self.cfo = hop.cfo
            self.shift = self.prev_shift = 0
            self.vote = self.vote_count = 0
            self.loop_freq = self.phase_error = self.kick = 0.0
        job.settings = settings = hop.settings
        win_start = hop.base + 86 + SYMBOL_LEN * symbol + hop.offset
        job.window_count = window_count = win_start + self.shift
        base_inc = self.cfo * carrier_hz(hop.freq) / SAMPLE_RATE
        if first:
            phase, inc = 0.0, base_inc
        else:
            anchor_phase, anchor_count, anchor_inc = self.anchor
            phase = anchor_phase + anchor_inc * (window_count - anchor_count) + self.kick
            inc = base_inc + self.loop_freq
        job.phase, job.inc = phase, inc
        job.shift_step = self.shift - self.prev_shift
        self.anchor = (phase, window_count, inc)
        self.kick = 0.0
        self.prev_shift = self.shift

        # FFT of the gained, derotated window
        index = np.arange(FFT_LEN)
        window = self.samples[:, window_count:window_count + FFT_LEN] * settings.gain / 256.0
        job.spectrum = np.fft.fft(window * np.exp(-2j * np.pi * (phase + inc * index)), axis=1)

        # Burst test against the stored estimate, then the noise update. An estimate that rests on
        # one symbol is raised to the one its restart replaced, rounded up to all ones of its bit
        # length. Over the threshold after a full run of bursts is a new noise level.
        null_sum = np.sum(np.abs(job.spectrum[:, NULL_BINS % FFT_LEN]) ** 2, axis=1)
        carried = np.array([2.0 ** int(value).bit_length() - 1.0 for value in self.carried])
        judged = np.maximum(self.noise, NOISE_FLOOR)
        judged = np.where(self.noise_count == 1, np.maximum(judged, carried), judged)
        over = (bool(settings.erase_en) & (self.noise_count != 0)
                & (null_sum / 2.0 ** settings.erase_burst_shift > judged))
        job.stream_burst = over & (self.burst_run < BURST_RUN_LIMIT)
        new_level = over & (self.burst_run == BURST_RUN_LIMIT)
        job.burst = burst = bool(np.any(job.stream_burst))
        job.restart = first | new_level
        job.count = np.where(job.restart, 1, np.minimum(self.noise_count + 1, 15))
        weight = np.where(job.count == 1, 0,
                          np.where(job.count <= 3, 1, np.where(job.count <= 7, 2, 3)))
        job.noise = np.where(job.restart, null_sum,
                             self.noise + (null_sum - self.noise) / 2.0 ** weight)
        job.variance = np.maximum(job.noise, NOISE_FLOOR)[:, None] / 8.0

        # Fine timing from the raw prefix and tail, not from a burst nor from a job with no clean
        # symbol of its hop before it
        job.blind = bool(settings.erase_en) and not first and not bool(np.all(self.seeded))
        body_start = win_start + 2
        heads = self.samples[:, body_start - 10:body_start]
        tails = self.samples[:, body_start + 22:body_start + 32]
        if not burst and not job.blind:
            self.cp_vote(heads, tails)
        return job

    def pilot_stage(self, job):
        """Pilots, alignment by the window move and the last step, smoothing, the common phase
        against the previous pilots and the stored state. Returns the pilots, whether the job
        follows the one of the last step, and the common phase correlation."""
        first, settings = job.first, job.settings
        follows = (not first and job.symbol == (self.step_symbol + 1) % 16
                   and not self.step_burst)
        least_squares = job.spectrum[:, PILOT_BINS % FFT_LEN] * PILOT_VALUES
        aligned = self.reference * self.step
        previous = self.previous.copy()
        if not first and job.shift_step != 0:
            turn = np.exp(2j * np.pi * PILOT_BINS * job.shift_step / FFT_LEN)
            aligned = aligned * turn
            previous = previous * turn
        previous[~self.seeded] = 0.0
        if settings.smooth_en and self.step_steady and follows:
            pilots = aligned + (least_squares - aligned) / 2.0 ** settings.smooth_shift
        else:
            pilots = least_squares
        rho = 0.0j
        if not first and not job.burst and not job.blind:
            rho = np.sum(least_squares * np.conj(previous))
            angle = np.angle(rho) / (2 * np.pi)
            self.phase_error = wrap_turn(self.phase_error + angle)
            self.kick = self.phase_error / 2.0
            self.loop_freq += self.phase_error / 256.0

        # Stored state. A burst symbol keeps its stream's estimate and reference, and keeps the
        # previous pilots as turned for its window move.
        keep = job.stream_burst
        self.reference = np.where(keep[:, None], self.reference, pilots)
        self.previous = np.where(keep[:, None], previous, least_squares)
        self.carried = np.where(keep | ~job.restart, self.carried, self.noise)
        self.noise = np.where(keep, self.noise, job.noise)
        self.noise_count = np.where(keep, self.noise_count, job.count)
        self.seeded = np.where(keep, self.seeded & (not first), True)
        self.burst_run = np.where(keep, self.burst_run + 1, 0)
        return pilots, follows, rho

    def step_stage(self, job, follows, rho):
        """The step of this job turns the reference of the next one. A correlation that short
        stays under the fixed-point floor of 4096 in 16 bits. The step is steady when it is
        within 3 degrees of the last one."""
        valid = follows and abs(rho) >= STEP_MAGNITUDE_MIN
        step = rho / abs(rho) if valid else 1.0 + 0.0j
        agreement = (step * np.conj(self.step)).real
        self.step_steady = valid and self.step_valid and agreement >= STEADY_COS
        self.step, self.step_valid = step, valid
        self.step_symbol = job.symbol
        self.step_burst = job.burst

    def equalize(self, job, channel, data):
        """Maximal-ratio sum, MMSE, decisions and bin erasure. Returns the equalized bins and
        their CSI, and leaves the decided points in job.point."""
        settings = job.settings
        csi = np.sum(np.abs(channel) ** 2 / job.variance, axis=0)
        signal = np.sum(np.conj(channel) * data / job.variance, axis=0)

        # Decision on the zero-forcing value, and the bin test |e|^2 > T c (1 + g |X|^2)
        point = decide(signal / np.maximum(csi, 1e-30), settings.mod16)
        error = signal - csi * point
        limit = 2.0 ** settings.erase_bin_shift * csi * (1.0 + NOISE_GAIN * np.abs(point) ** 2)
        tested = settings.erase_en and bool(np.all(job.count >= 2))
        self.erased = (np.full(len(DATA_BINS), job.burst)
                       | (tested & (np.abs(error) ** 2 > limit)))
        self.burst = job.burst
        job.point = point
        return signal / (csi + 1.0), csi


def decide(forced, mod16):
    """Nearest constellation point to each zero-forcing value, component by component"""
    levels = QAM16_LEVELS if mod16 else QPSK_LEVELS
    return (levels[np.argmin(np.abs(forced.real[..., None] - levels), axis=-1)]
            + 1j * levels[np.argmin(np.abs(forced.imag[..., None] - levels), axis=-1)])


class Job:
    """What the stages of one data job pass on to each other."""


def read_run(path):
    run = {"config": []}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "config":
                run["config"].append([int(value) for value in fields[1:]])
            elif fields[0] in ("samples", "points"):
                run[fields[0]] = fields[1]
            else:
                run[fields[0]] = [int(value) for value in fields[1:]]
    return run


def main():
    run = read_run(sys.argv[1])
    raw = np.loadtxt(run["samples"], dtype=np.int64, ndmin=2)
    samples = (raw[:, 0::2] + 1j * raw[:, 1::2]).T
    sent = {}
    for row in np.loadtxt(run["points"], ndmin=2):
        sent[(int(row[0]), int(row[1]), int(row[2]))] = row[3] + 1j * row[4]

    link = Link(samples)
    changes = sorted(run["config"])
    boundary, first_hop, seed = run["start"]
    outputs = []
    for count in range(samples.shape[1]):
        while changes and changes[0][0] == count:
            link.settings = Settings(*changes.pop(0)[1:])
        if count == 0:
            link.start(boundary, first_hop, seed)
        link.tick(count)
        while link.jobs:
            hop, symbol = link.jobs.pop(0)
            equalized, _ = link.process(hop, symbol)
            outputs.append(((hop.hop - first_hop) & 0xFFFF, symbol, equalized, link.erased,
                            link.burst))

    error_power = 0.0
    signal_power = 0.0
    points = 0
    for hop_index, symbol, equalized, _, _ in outputs:
        for j, value in enumerate(equalized):
            point = sent.get((hop_index, symbol, j))
            if point is None:
                continue
            error_power += abs(value - point) ** 2
            signal_power += abs(point) ** 2
            points += 1
    evm_db = 10.0 * np.log10(error_power / signal_power) if signal_power > 0 else 100.0

    with open(sys.argv[2], "w") as handle:
        handle.write(f"evm_db {evm_db:.4f}\n")
        handle.write(f"error_power {error_power:.9e}\n")
        handle.write(f"signal_power {signal_power:.9e}\n")
        handle.write(f"points {points}\n")
        handle.write(f"symbols {len(outputs)}\n")
        handle.write(f"hits {sum(hop.hit for hop in link.hops)}\n")
        for number, hop in enumerate(link.hops):
            cfo_hz = hop.cfo * carrier_hz(hop.freq)
            handle.write(f"hop{number} {hop.offset} {int(hop.hit)} {cfo_hz:.1f}\n")
        bursts = sum(1 for output in outputs if output[4])
        erased = sum(int(np.sum(output[3])) for output in outputs if not output[4])
        handle.write(f"erased_bins {erased}\n")
        handle.write(f"burst_symbols {bursts}\n")
        for hop_index, symbol, _, marks, burst in outputs:
            if np.any(marks):
                bits = sum(1 << j for j in range(len(marks)) if marks[j])
                handle.write(f"erased {hop_index} {symbol} {int(burst)} {bits}\n")


if __name__ == "__main__":
    main()
