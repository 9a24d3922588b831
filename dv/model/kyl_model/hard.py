"""Weighted bit-flipping decoder of the hard core, bit-exact to the hard decoder specification."""

from dataclasses import dataclass

import numpy as np

HARD_D = 6
COUNT_MAX = 15
PAIRS = 4
MAX_COLUMN_WORDS = 5


@dataclass
class HardResult:
    success: bool
    x: np.ndarray
    sweeps: int
    syndrome_weight: int
    steps: int


def column_words(hard_list):
    """Longest run of words ending at a last word or at the end of the list, 1 to 5."""
    longest = run = 0
    for _, _, last in hard_list:
        run += 1
        longest = max(longest, run)
        if last:
            run = 0
    return min(max(longest, 1), MAX_COLUMN_WORDS)


def landing_delay(hard_list, delay=HARD_D):
    """Steps from a word to the step that first reads its rows with the column's flips."""
    return delay + column_words(hard_list) - 1


class HardSchedule:
    """Hard list of a profile as the core walks it: one entry per word."""

    def __init__(self, profile):
        self.z = profile.z
        self.nb = profile.nb
        self.mb = profile.mb
        self.column_words = column_words(profile.hard_list)
        lanes = np.arange(self.z)
        self.words = []
        for col, pairs, last in profile.hard_list:
            # lane c of the word reads syndrome bit (c - k) mod Z of its row
            reads = [(row, (lanes - shift) % self.z) for row, shift in pairs]
            # bit c of the column covers check (c - k) mod Z, so row lane r takes flip (r + k)
            flips = [(row, (lanes + shift) % self.z) for row, shift in pairs]
            self.words.append((col, reads, bool(last), flips))

    def __len__(self):
        return len(self.words)


def build_syndrome(schedule, x_blocks):
    """Syndrome from the hard list, as the core builds it before step 0."""
    batch = x_blocks.shape[0]
    s = np.zeros((batch, schedule.mb, schedule.z), dtype=np.uint8)
    for col, _, _, flips in schedule.words:
        for row, index in flips:
            s[:, row] ^= x_blocks[:, col][:, index]
    return s


def sweep_count(stop_step, words):
    """Sweeps reported for a stop before step stop_step: 0 before step 0, else s + 1."""
    if stop_step == 0:
        return 0
    return stop_step // words + 1


def decode_batch(profile, y, thresholds=None, bf_weight=None, sweep_limit=None, delay=HARD_D,
                 schedule=None, sweep_rule=sweep_count, observe=None):
    """Decode a batch of read words y (B, N). Returns per-codeword arrays.

    success (B,) bool, x (B, N) uint8, sweeps (B,), syndrome_weight (B,), steps (B,) where steps is
    the step before which the decoder stopped, or the full step count at the sweep limit.
    delay is D, and the rows of each word land landing_delay steps after the word.
    observe, when given, is called before each stop check with (step, syndrome weight, pending
    flipped bits, active mask).
    """
    thresholds = list(profile.thresholds if thresholds is None else thresholds)
    bf_weight = profile.bf_weight if bf_weight is None else bf_weight
    sweep_limit = profile.sweep_limit if sweep_limit is None else sweep_limit
    schedule = schedule or HardSchedule(profile)
    z, nb = profile.z, profile.nb
    y = np.atleast_2d(np.asarray(y, dtype=np.uint8))
    batch = y.shape[0]
    y_blocks = y.reshape(batch, nb, z)
    x_blocks = y_blocks.copy()
    words = len(schedule)
    landing = delay + schedule.column_words - 1

    s = build_syndrome(schedule, x_blocks)
    weight = s.reshape(batch, -1).sum(axis=1).astype(np.int64)
    active = np.ones(batch, dtype=bool)
    stop_step = np.full(batch, sweep_limit * words, dtype=np.int64)
    success = np.zeros(batch, dtype=bool)

    # rows of each word on their way to the syndrome, by due step; the last word ends the pending
    pipeline = {}
    pending_bits = np.zeros(batch, dtype=np.int64)
    column_steps = []

    def apply_flips(entry):
        nonlocal weight
        flips, f, _ = entry
        for row, index in flips:
            change = f[:, index]
            before = s[:, row]
            weight += change.sum(axis=1, dtype=np.int64) - 2 * (change & before).sum(axis=1, dtype=np.int64)
            s[:, row] = before ^ change

    u = np.zeros((batch, z), dtype=np.int64)
    step = 0
    for sweep in range(sweep_limit):
        threshold = thresholds[min(sweep, 7)]
        for col, reads, last, flips in schedule.words:
            entry = pipeline.pop(step, None)
            if entry is not None:
                apply_flips(entry)
                if entry[2]:
                    pending_bits -= entry[1].sum(axis=1, dtype=np.int64)

            if observe is not None:
                observe(step, weight, pending_bits, active)

            # stop rule
            done = active & (weight == 0) & (pending_bits == 0)
            if done.any():
                stop_step[done] = step
                success[done] = True
                active &= ~done
                if not active.any():
                    break

            for row, index in reads:
                u += s[:, row][:, index]
            column_steps.append((step, flips))
            if last:
                energy = np.minimum(u, COUNT_MAX) + bf_weight * (x_blocks[:, col] != y_blocks[:, col])
                f = ((energy >= threshold) & active[:, None]).astype(np.uint8)
                x_blocks[:, col] ^= f
                if f.any():
                    for word_step, word_flips in column_steps:
                        pipeline[word_step + landing] = (word_flips, f, word_step == step)
                    pending_bits += f.sum(axis=1, dtype=np.int64)
                u[:] = 0
                column_steps = []
            step += 1
        if not active.any():
            break

    # sweep limit: every pending flip lands
    for due in sorted(pipeline):
        apply_flips(pipeline[due])
    finished = active & (weight == 0)
    success |= finished

    sweeps = np.array([sweep_rule(int(g), words) if not a else sweep_limit
                       for g, a in zip(stop_step, active)], dtype=np.int64)
    return success, x_blocks.reshape(batch, -1), sweeps, weight.copy(), stop_step


def decode(profile, y, **options):
    success, x, sweeps, weight, steps = decode_batch(profile, np.asarray(y)[None, :], **options)
    return HardResult(bool(success[0]), x[0], int(sweeps[0]), int(weight[0]), int(steps[0]))


def decode_reference(profile, y, delay=HARD_D):
    """Direct, unvectorized transcription of the reference form, for cross-checking decode()."""
    z = profile.z
    hard_list = profile.hard_list
    landing = landing_delay(hard_list, delay)
    y = np.asarray(y, dtype=np.uint8)
    x = y.copy()
    s = profile.syndrome(x).reshape(profile.mb, z)
    pending = []
    g = 0
    column = []
    thresholds = profile.thresholds
    words = len(hard_list)

    def land(f, pairs):
        for row, shift in pairs:
            for c in range(z):
                if f[c]:
                    s[row, (c - shift) % z] ^= 1

    for sweep in range(profile.sweep_limit):
        u = np.zeros(z, dtype=np.int64)
        for col, pairs, last in hard_list:
            for due, f, word_pairs, _ in [p for p in pending if p[0] == g]:
                land(f, word_pairs)
            pending = [p for p in pending if p[0] != g]
            if not s.any() and not any(p[3] and p[1].any() for p in pending):
                return HardResult(True, x, sweep_count(g, words), 0, g)
            column.append((g, pairs))
            for row, shift in pairs:
                for c in range(z):
                    u[c] += s[row, (c - shift) % z]
            if last:
                seg = slice(col * z, (col + 1) * z)
                e = np.minimum(u, COUNT_MAX) + profile.bf_weight * (x[seg] != y[seg])
                f = (e >= thresholds[min(sweep, 7)]).astype(np.uint8)
                x[seg] ^= f
                for step, word_pairs in column:
                    pending.append((step + landing, f, word_pairs, step == g))
                u = np.zeros(z, dtype=np.int64)
                column = []
            g += 1
    for _, f, word_pairs, _ in pending:
        land(f, word_pairs)
    weight = int(s.sum())
    return HardResult(weight == 0, x, profile.sweep_limit, weight, g)


def zero_syndrome_with_pending(profile, y, **options):
    """Per read word, the first step at which the syndrome reads zero while a flip is on its way
    to it, or -1. y is one word (N,) or a batch (B, N)."""
    y = np.asarray(y)
    batch = np.atleast_2d(y)
    found = np.full(batch.shape[0], -1, dtype=np.int64)

    def observe(step, weight, pending, active):
        hit = active & (weight == 0) & (pending > 0) & (found < 0)
        found[hit] = step

    decode_batch(profile, batch, observe=observe, **options)
    return found if y.ndim == 2 else int(found[0])
