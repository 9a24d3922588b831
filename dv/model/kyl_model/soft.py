"""Layered offset min-sum in fixed point, bit-exact to the soft decoder specification, the LLR maps,
and a floating-point belief-propagation decoder for comparison."""

from dataclasses import dataclass

import numpy as np

LLR_MAX = 15
POST_MAX = 63
MAG_MAX = 31
MAX_ITER = 30


@dataclass
class SoftResult:
    success: bool
    x: np.ndarray
    iterations: int
    syndrome_weight: int
    count_pass: bool = False
    posteriors: np.ndarray = None


def sat(values, limit):
    return np.clip(values, -limit, limit)


# LLR maps

class LlrMap:
    """One LLR map: one_sense[b] for a single read, three_sense[p] for p = b0 + 2 b1 + 4 b2."""

    def __init__(self, one_sense, three_sense):
        self.one_sense = [int(v) for v in one_sense]
        self.three_sense = [int(v) for v in three_sense]
        for value in self.one_sense + self.three_sense:
            if not -LLR_MAX <= value <= LLR_MAX:
                raise ValueError("LLR outside -15 to 15")
        if len(self.one_sense) != 2 or len(self.three_sense) != 8:
            raise ValueError("a map has two one-sense and eight three-sense entries")

    def word(self):
        """kyl_llr_map_t: one_sense[0] in bits 4:0, then one_sense[1], three_sense[0..7]."""
        word = 0
        for index, value in enumerate(self.one_sense + self.three_sense):
            word |= (value & 0x1F) << (5 * index)
        return word

    @classmethod
    def from_word(cls, word):
        values = []
        for index in range(10):
            field = (word >> (5 * index)) & 0x1F
            values.append(field - 32 if field >= 16 else field)
        return cls(values[:2], values[2:])

    def map_one(self, read0):
        table = np.array(self.one_sense, dtype=np.int64)
        return table[np.asarray(read0, dtype=np.int64)]

    def map_three(self, read0, read1, read2):
        pattern = (np.asarray(read0, dtype=np.int64) + 2 * np.asarray(read1, dtype=np.int64) +
                   4 * np.asarray(read2, dtype=np.int64))
        return np.array(self.three_sense, dtype=np.int64)[pattern]


def quantize_llr(llr, scale):
    """Floating LLRs to channel LLRs: round(llr * scale) saturated to -15..15."""
    return sat(np.rint(np.asarray(llr) * scale), LLR_MAX).astype(np.int64)


def measured_map(nand, scale=2.0, cells=200000, seed=0):
    """LLR map whose entries are the measured LLRs of each read pattern, scaled and quantized."""
    rng = np.random.default_rng(seed)
    bits = rng.integers(0, 2, cells, dtype=np.uint8)
    nand.program(bits)
    reads = nand.soft_reads()

    def llr_of(pattern_bits, count):
        out = []
        for pattern in range(count):
            hit = pattern_bits == pattern
            zeros = np.count_nonzero(hit & (bits == 0)) + 0.5
            ones = np.count_nonzero(hit & (bits == 1)) + 0.5
            out.append(np.log(zeros / ones))
        return out

    one = llr_of(reads[0].astype(np.int64), 2)
    three = llr_of(reads[0] + 2 * reads[1].astype(np.int64) + 4 * reads[2].astype(np.int64), 8)
    return LlrMap(quantize_llr(one, scale), quantize_llr(three, scale))


# fixed-point layered min-sum

class SoftSchedule:
    def __init__(self, profile):
        self.z = profile.z
        self.nb = profile.nb
        self.layers = []
        lanes = np.arange(profile.z)
        layer = []
        previous_row = None
        for index, (row, col, shift) in enumerate(profile.soft_list):
            if previous_row is not None and row != previous_row:
                self.layers.append(layer)
                layer = []
            layer.append((index, col, (lanes + shift) % profile.z))
            previous_row = row
        if layer:
            self.layers.append(layer)
        self.edges = len(profile.soft_list)


def decode_fixed_batch(profile, llr, budget, ms_offset=None, schedule=None, trace=None):
    """Decode channel LLRs (B, N), positive meaning 0. Returns success, x, iterations, weight.

    x is the delivered word and the weight that of the count pass, so it is 0 for a success.
    When trace is a list, every iteration appends the clean flags and the syndrome weight of the
    decisions after it, one per codeword.
    """
    return _decode_fixed(profile, llr, budget, ms_offset, schedule, trace)[:4]


def _decode_fixed(profile, llr, budget, ms_offset, schedule, trace, cap=MAG_MAX, hold=True):
    offset = profile.ms_offset if ms_offset is None else ms_offset
    if not 1 <= budget <= MAX_ITER:
        raise ValueError("iteration budget must be 1 to 30")
    schedule = schedule or SoftSchedule(profile)
    llr = np.atleast_2d(np.asarray(llr, dtype=np.int64))
    if np.abs(llr).max(initial=0) > LLR_MAX:
        raise ValueError("channel LLR outside -15 to 15")
    batch = llr.shape[0]
    z, nb = profile.z, profile.nb

    # results of every codeword, filled in as its decode ends
    success = np.zeros(batch, dtype=bool)
    iterations = np.full(batch, budget, dtype=np.int64)
    counted = np.zeros(batch, dtype=bool)
    delivered = np.zeros((batch, nb, z), dtype=bool)
    final_post = np.zeros((batch, nb, z), dtype=np.int64)
    last_clean = np.zeros(batch, dtype=bool)
    last_weight = np.zeros(batch, dtype=np.int64)

    # state of the decodes still running, one row each
    rows = np.arange(batch)
    post = llr.reshape(batch, nb, z).copy()
    messages = np.zeros((schedule.edges, batch, z), dtype=np.int64)
    kept = post < 0

    for iteration in range(budget):
        dirty = np.zeros(len(rows), dtype=bool)
        kept_fail = np.zeros(len(rows), dtype=bool)
        for layer in schedule.layers:
            # exact syndrome of the kept word, one layer at a time
            kept_parity = np.bitwise_xor.reduce(
                np.stack([kept[:, col][:, index] for _, col, index in layer]), axis=0)
            kept_fail |= kept_parity.any(axis=1)

            read = np.stack([post[:, col][:, index] for _, col, index in layer])
            q = sat(read - messages[[edge for edge, _, _ in layer]], POST_MAX)
            if hold:
                q = np.where(np.abs(read) == POST_MAX, read, q)
            magnitude = np.minimum(np.abs(q), cap)
            negative = q < 0
            position = np.argmin(magnitude, axis=0)
            first = np.take_along_axis(magnitude, position[None], axis=0)[0]
            masked = magnitude.copy()
            np.put_along_axis(masked, position[None], cap, axis=0)
            second = masked.min(axis=0)
            parity = np.bitwise_xor.reduce(negative, axis=0)
            dirty |= np.bitwise_xor.reduce(read < 0, axis=0).any(axis=1)
            for slot, (edge, col, index) in enumerate(layer):
                chosen = np.where(position == slot, second, first)
                size = np.maximum(chosen - offset, 0)
                sign = parity ^ negative[slot]
                r_new = np.where(sign, -size, size)
                messages[edge] = r_new
                updated = sat(q[slot] + r_new, POST_MAX)
                dirty |= ((updated < 0) != (read[slot] < 0)).any(axis=1)
                post[:, col, index] = updated

        if trace is not None:
            after = (post < 0).astype(np.uint8).reshape(len(rows), -1)
            last_clean[rows] = ~dirty
            last_weight[rows] = profile.syndrome(after).sum(axis=1)
            trace.append((last_clean.copy(), last_weight.copy()))

        # the kept word of the iteration before is delivered when its syndrome is zero
        done = ~kept_fail
        ended = rows[done]
        success[ended] = True
        iterations[ended] = iteration + 1
        delivered[ended] = kept[done]
        final_post[ended] = post[done]
        kept = post < 0
        if done.any():
            going = ~done
            rows = rows[going]
            post = post[going]
            kept = kept[going]
            messages = messages[:, going]
        if not len(rows):
            break

    # count pass of the decodes that used up their budget
    counted[rows] = True
    delivered[rows] = kept
    final_post[rows] = post
    x = delivered.astype(np.uint8).reshape(batch, -1)
    weight = profile.syndrome(x).sum(axis=1).astype(np.int64)
    success |= counted & (weight == 0)
    return success, x, iterations, weight, final_post.reshape(batch, -1), counted


def decode_fixed(profile, llr, budget, ms_offset=None, trace=None, message_cap=MAG_MAX,
                 hold_saturated=True):
    """One codeword; trace, when a list, gets (clean, syndrome weight) of every iteration.

    A message_cap other than 31, or hold_saturated off (a saturated posterior less its old
    message as Q), is outside the specification. Tests use them to find words that tell these
    rules apart.
    """
    steps = []
    success, x, iterations, weight, post, counted = _decode_fixed(
        profile, np.asarray(llr)[None, :], budget, ms_offset, None, steps, message_cap,
        hold_saturated)
    if trace is not None:
        trace += [(bool(clean[0]), int(after[0])) for clean, after in steps]
    return SoftResult(bool(success[0]), x[0], int(iterations[0]), int(weight[0]),
                      bool(counted[0]), post[0])


def decode_reference(profile, llr, budget, ms_offset=None):
    """Unvectorized transcription of the soft decoder text, for cross-checking decode_fixed()."""
    offset = profile.ms_offset if ms_offset is None else ms_offset
    z = profile.z
    post = [int(v) for v in llr]
    flags = profile.soft_last_flags()
    layers = []
    current = []
    for entry, last in zip(profile.soft_list, flags):
        current.append(entry)
        if last:
            layers.append(current)
            current = []
    old = {}

    def clip(value):
        return max(-POST_MAX, min(POST_MAX, value))

    kept = [int(p < 0) for p in post]
    for iteration in range(budget):
        kept_zero = True
        for layer_index, layer in enumerate(layers):
            for c in range(z):
                check = 0
                for _, col, shift in layer:
                    check ^= kept[col * z + (c + shift) % z]
                if check:
                    kept_zero = False

                # a saturated posterior is taken as Q without its old message
                qs = []
                for position, (_, col, shift) in enumerate(layer):
                    bit = col * z + (c + shift) % z
                    if abs(post[bit]) == POST_MAX:
                        qs.append(post[bit])
                    else:
                        qs.append(clip(post[bit] - old.get((layer_index, position, c), 0)))

                # min-finder, both minima from 31
                m1, m2, where = MAG_MAX, MAG_MAX, 0
                for position, q in enumerate(qs):
                    magnitude = min(abs(q), MAG_MAX)
                    if magnitude < m1:
                        m1, m2, where = magnitude, m1, position
                    elif magnitude < m2:
                        m2 = magnitude
                parity = 0
                for q in qs:
                    parity ^= int(q < 0)

                for position, (_, col, shift) in enumerate(layer):
                    m = m2 if position == where else m1
                    size = max(m - offset, 0)
                    sign = parity ^ int(qs[position] < 0)
                    r_new = -size if sign else size
                    old[(layer_index, position, c)] = r_new
                    bit = col * z + (c + shift) % z
                    post[bit] = clip(qs[position] + r_new)
        if kept_zero:
            return SoftResult(True, np.array(kept, dtype=np.uint8), iteration + 1, 0, False,
                              np.array(post))
        kept = [int(p < 0) for p in post]
    x = np.array(kept, dtype=np.uint8)
    weight = int(profile.syndrome(x).sum())
    return SoftResult(weight == 0, x, budget, weight, True, np.array(post))


# floating-point belief propagation

def _phi(values):
    values = np.clip(values, 1e-12, 40.0)
    return -np.log(np.tanh(values / 2.0))


def decode_bp_batch(profile, llr, max_iterations):
    """Flooding sum-product on floating LLRs (B, N). Returns success, x, iterations."""
    llr = np.atleast_2d(np.asarray(llr, dtype=float))
    batch = llr.shape[0]
    z, nb = profile.z, profile.nb
    lanes = np.arange(z)
    edges = [(row, col, (lanes + shift) % z) for row, col, shift in profile.base]
    rows = {}
    for edge, (row, _, _) in enumerate(edges):
        rows.setdefault(row, []).append(edge)
    success = np.zeros(batch, dtype=bool)
    iterations = np.full(batch, max_iterations, dtype=np.int64)
    x_out = (llr < 0).astype(np.uint8)

    # only the decodes still running are carried on
    running = np.arange(batch)
    channel = llr.reshape(batch, nb, z)
    check_msg = np.zeros((len(edges), batch, z))

    for iteration in range(max_iterations):
        total = channel.copy()
        for edge, (row, col, index) in enumerate(edges):
            total[:, col, index] += check_msg[edge]
        var_msg = np.stack([total[:, col][:, index] - check_msg[edge]
                            for edge, (row, col, index) in enumerate(edges)])
        for row, members in rows.items():
            block = var_msg[members]
            magnitude = _phi(np.abs(block))
            negative = block < 0
            magnitude_sum = magnitude.sum(axis=0)
            parity = np.bitwise_xor.reduce(negative, axis=0)
            for slot, edge in enumerate(members):
                size = _phi(magnitude_sum - magnitude[slot])
                check_msg[edge] = np.where(parity ^ negative[slot], -size, size)

        total = channel.copy()
        for edge, (row, col, index) in enumerate(edges):
            total[:, col, index] += check_msg[edge]
        x = (total < 0).astype(np.uint8).reshape(len(running), -1)
        done = ~profile.syndrome(x).any(axis=1)
        success[running[done]] = True
        iterations[running[done]] = iteration + 1
        x_out[running] = x
        going = ~done
        running = running[going]
        channel = channel[going]
        check_msg = check_msg[:, going]
        if not len(running):
            break
    return success, x_out, iterations
