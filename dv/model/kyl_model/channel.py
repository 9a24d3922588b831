"""Threshold-voltage NAND channel and a channel transfer model."""

import heapq
import math

import numpy as np

# TLC: 8 states, Gray-coded so neighbouring states differ in one page bit
GRAY = [0b111, 0b110, 0b100, 0b101, 0b001, 0b000, 0b010, 0b011]
PAGES = 3

# the upper page has one read level, with bit 1 below it, as the tracking sign convention assumes
TRACKING_PAGE = 2

# read-level step of the sequencers, in the units of the state spacing (volts)
LEVEL_STEP = 0.025


def page_bit(state, page):
    return (GRAY[state] >> page) & 1


class NandChannel:
    """Cells of one word line, stored once and sensed as often as asked.

    State means are spaced by one volt; every state has the same sigma except the erased state,
    which is wider. A retention shift moves every programmed state down by shift volts, so the
    best read levels sit below the default ones. A drift moves every state of the word line, the
    erased one included, by drift level steps of level_step volts, signed. An offset index is read
    as a signed byte and moves every read level of the page by index * offset_step volts, and a
    level shift, also a signed byte, moves them by a further level_shift * level_step volts.
    """

    def __init__(self, sigma=0.12, erased_sigma_ratio=1.5, shift=0.0, offset_step=0.02,
                 soft_delta=0.06, page=1, seed=0, drift=0, level_step=LEVEL_STEP):
        self.sigma = sigma
        self.erased_sigma_ratio = erased_sigma_ratio
        self.shift = shift
        self.offset_step = offset_step
        self.soft_delta = soft_delta
        self.page = page
        self.drift = drift
        self.level_step = level_step
        # own stream, so that data drawn with the same seed elsewhere stays independent of the cells
        self.rng = np.random.default_rng([seed, 0x4E414E44])
        self.cells = None
        self.states = None

    # levels
    def means(self):
        means = np.arange(8, dtype=float) + self.drift * self.level_step
        means[1:] -= self.shift
        return means

    def sigmas(self):
        sigmas = np.full(8, self.sigma)
        sigmas[0] *= self.erased_sigma_ratio
        return sigmas

    def read_levels(self, page=None):
        """Default levels of a page: midway between the nominal means where its bit changes."""
        page = self.page if page is None else page
        return [k + 0.5 for k in range(7) if page_bit(k, page) != page_bit(k + 1, page)]

    # storage
    def program(self, bits, other_pages=None):
        """Store bits on the channel page; the other pages hold random data unless given."""
        bits = np.asarray(bits, dtype=np.uint8)
        count = bits.size
        pages = {}
        for page in range(PAGES):
            if page == self.page:
                pages[page] = bits
            elif other_pages is not None and page in other_pages:
                pages[page] = np.asarray(other_pages[page], dtype=np.uint8)
            else:
                pages[page] = self.rng.integers(0, 2, count, dtype=np.uint8)
        code = sum(pages[p].astype(np.int64) << p for p in range(PAGES))
        inverse = np.zeros(8, dtype=np.int64)
        for state, gray in enumerate(GRAY):
            inverse[gray] = state
        self.states = inverse[code]
        self.cells = self.means()[self.states] + self.sigmas()[self.states] * \
            self.rng.standard_normal(count)
        return self.states

    def level_offset(self, offset_index=0, level_shift=0):
        return offset_value(offset_index) * self.offset_step + \
            offset_value(level_shift) * self.level_step

    def sense(self, offset_index=0, delta=0.0, level_shift=0):
        """Read the stored page with every level moved by the offset index, level shift and
        delta."""
        if self.cells is None:
            raise RuntimeError("nothing programmed")
        levels = np.array(self.read_levels()) + self.level_offset(offset_index, level_shift) + delta
        crossings = (self.cells[:, None] > levels[None, :]).sum(axis=1)
        return (page_bit(0, self.page) ^ (crossings & 1)).astype(np.uint8)

    def read(self, offset_index=0, sense_index=0, level_shift=0):
        """Sense index 0 at the level of the offset and shift, 1 and 2 at -delta and +delta
        around it."""
        delta = {0: 0.0, 1: -self.soft_delta, 2: self.soft_delta}[sense_index]
        return self.sense(offset_index, delta, level_shift)

    def soft_reads(self, level_shift=0):
        return [self.read(0, sense, level_shift) for sense in range(3)]

    def error_rates(self, offset_index=0, level_shift=0):
        """Expected rates per bit of 1 read as 0 and of 0 read as 1, over uniform states. A
        decode that succeeds corrects exactly these, as corr_0to1 and corr_1to0."""
        levels = np.array(self.read_levels()) + self.level_offset(offset_index, level_shift)
        return directed_error_rates(self.means(), self.sigmas(), levels, self.page)

    def rber(self, offset_index=0, level_shift=0):
        """Expected raw bit error rate of a read at an offset and level shift."""
        return sum(self.error_rates(offset_index, level_shift))

    def best_shift(self, lower=-16, upper=16, offset_index=0):
        """Level shift within the limits with the fewest expected raw errors, the smaller
        magnitude on a tie."""
        shifts = sorted(range(lower, upper + 1), key=abs)
        return min(shifts, key=lambda shift: self.rber(offset_index, shift))

    def expected_corrections(self, bits, offset_index=0, level_shift=0):
        """Mean corr_0to1 and corr_1to0 of a successful decode of a read of bits cells."""
        to_one, to_zero = self.error_rates(offset_index, level_shift)
        return bits * to_one, bits * to_zero


def offset_value(index):
    index = int(index) & 0xFF
    return index - 256 if index >= 128 else index


def _gauss_above(level, mean, sigma):
    return 0.5 * math.erfc((level - mean) / (sigma * math.sqrt(2.0)))


def directed_error_rates(means, sigmas, levels, page):
    """Probability per bit, over uniform states, that a stored 1 reads 0 and that a stored 0
    reads 1."""
    levels = sorted(levels)
    totals = [0.0, 0.0]
    for state in range(8):
        bit = page_bit(state, page)
        first = page_bit(0, page)
        bounds = [-math.inf] + list(levels) + [math.inf]
        for region in range(len(bounds) - 1):
            if first ^ (region & 1) == bit:
                continue
            low = _gauss_above(bounds[region], means[state], sigmas[state]) \
                if bounds[region] != -math.inf else 1.0
            high = _gauss_above(bounds[region + 1], means[state], sigmas[state]) \
                if bounds[region + 1] != math.inf else 0.0
            totals[1 - bit] += low - high
    return totals[0] / 8, totals[1] / 8


def page_error_rate(means, sigmas, levels, page):
    return sum(directed_error_rates(means, sigmas, levels, page))


def sigma_for_rber(target, erased_sigma_ratio=1.5, shift=0.0, page=1):
    """Sigma at which a default read of the page has the target raw bit error rate."""
    channel = NandChannel(erased_sigma_ratio=erased_sigma_ratio, shift=shift, page=page)
    low, high = 1e-3, 2.0
    for _ in range(80):
        middle = math.sqrt(low * high)
        channel.sigma = middle
        if channel.rber() < target:
            low = middle
        else:
            high = middle
    return math.sqrt(low * high)


def bsc(bits, rber, rng):
    """Independent bit errors, for runs that need no cell model."""
    bits = np.asarray(bits, dtype=np.uint8)
    return bits ^ (rng.random(bits.shape) < rber).astype(np.uint8)


class TransferModel:
    """Sixteen channel sequencers sharing one ingest stream.

    A request waits for its die's channel, senses for sense_cycles unless it is a transfer only,
    then moves its beats at one beat per beat_interval cycles on that channel. The stream carries
    one beat a cycle, so at most one channel's beat leaves per cycle; the oldest ready beat wins.
    All latencies are in clock cycles and scaled well below real NAND timing.
    """

    def __init__(self, channels=16, sense_cycles=2000, beat_interval=16, command_cycles=8):
        self.channels = channels
        self.sense_cycles = sense_cycles
        self.beat_interval = beat_interval
        self.command_cycles = command_cycles
        self.channel_free = [0] * channels

    def channel_of(self, die):
        return die % self.channels

    def schedule(self, requests):
        """requests: (time, key, die, beats, transfer_only). Returns (cycle, key, beat) in order."""
        ready = []
        for time, key, die, beats, transfer_only in sorted(requests, key=lambda r: r[0]):
            channel = self.channel_of(die)
            start = max(time + self.command_cycles, self.channel_free[channel])
            if not transfer_only:
                start += self.sense_cycles
            for beat in range(beats):
                heapq.heappush(ready, (start + beat * self.beat_interval, key, beat))
            self.channel_free[channel] = start + beats * self.beat_interval
        stream = []
        cycle = 0
        while ready:
            at, key, beat = heapq.heappop(ready)
            cycle = max(cycle, at)
            stream.append((cycle, key, beat))
            cycle += 1
        return stream
