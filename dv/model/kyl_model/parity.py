"""Cross-page parity: accumulators, member records, admission rules, parity weights and the
combining LLR of the interface document, section Cross-page parity."""

import copy

import numpy as np

NUM_ACC = 4
ACC_WORDS = 76
WORD_BITS = 512
COUNT_MAX = 255
WEIGHT_MAX = 15
LLR_MAX = 15
STEP_LAST = 16

ROLE_NONE = 0
ROLE_MEMBER = 1
ROLE_COMBINE = 2
ROLE_RESERVED = 3

RECORD_NOTHING = 0
RECORD_ADDED = 1
RECORD_FAILED = 2
RECORD_NAMES = {RECORD_NOTHING: "nothing", RECORD_ADDED: "added", RECORD_FAILED: "failed"}

# registers
REG_CNT_PAR_COMMITS = 0x0D8
REG_CNT_PAR_DROPS = 0x0DC
REG_PAR_OPEN = 0x140
REG_PAR_CLOSE = 0x144
REG_PAR_STATUS = 0x150
REG_PAR_COUNTS = 0x160
PAR_STATUS_RESET = 0x2

# LLR map word: one_sense and three_sense in bits 49:0, weight k in bits 53 + 4k to 50 + 4k
WEIGHT_BASE = 50
MAP_KEPT_MASK = (1 << 66) - 1


def words_of(n):
    """Words of 512 bits that a codeword of n bits takes, as the stream and the word count do."""
    return -(-n // WORD_BITS)


def to_words(bits, words=None):
    """Codeword bits as rows of 512, bit i in bit i mod 512 of word i / 512, zero above n."""
    bits = np.asarray(bits, dtype=np.uint8)
    words = words_of(bits.size) if words is None else words
    out = np.zeros(words * WORD_BITS, dtype=np.uint8)
    out[:bits.size] = bits
    return out.reshape(words, WORD_BITS)


# weights and combining LLRs

def map_weights(word):
    """The four parity weights of an LLR map word, for 0, 1, 2 and 3 or more failed members."""
    return [(int(word) >> (WEIGHT_BASE + 4 * k)) & 0xF for k in range(4)]


def map_word(one_sense, three_sense, weights=(0, 0, 0, 0)):
    """kyl_par_llr_map_t of a map with its weights, reserved bits 71:66 zero."""
    word = 0
    for index, value in enumerate(list(one_sense) + list(three_sense)):
        word |= (int(value) & 0x1F) << (5 * index)
    for k, weight in enumerate(weights):
        if not 0 <= weight <= WEIGHT_MAX:
            raise ValueError("parity weight outside 0 to 15")
        word |= int(weight) << (WEIGHT_BASE + 4 * k)
    return word


def three_sense_fields(word):
    """three_sense[p] of a map word as 5-bit two's-complement values, -16 included."""
    values = []
    for index in range(8):
        field = (int(word) >> (5 * (2 + index))) & 0x1F
        values.append(field - 32 if field >= 16 else field)
    return values


def bound_weight(word, failed, lost):
    """W of a combine: 0 with a lost member, else the weight for min(failed, 3) failed members."""
    if lost > 0:
        return 0
    return map_weights(word)[min(failed, 3)]


def combine_llr(channel_llr, acc_bits, weight):
    """L + W for an accumulator bit of 0 and L - W for 1, saturated to -15 to 15."""
    channel_llr = np.asarray(channel_llr, dtype=np.int64)
    acc_bits = np.asarray(acc_bits, dtype=np.int64)
    if not 0 <= weight <= WEIGHT_MAX:
        raise ValueError("parity weight outside 0 to 15")
    summed = np.where(acc_bits == 0, channel_llr + weight, channel_llr - weight)
    return np.clip(summed, -LLR_MAX, LLR_MAX)


def combining_llrs(word, reads, image_bits, weight):
    """Channel LLRs of a combining load: three_sense[b0 + 2 b1 + 4 b2] of the three reads, or 0
    for a lost read (reads None), each combined with the accumulator bit of its codeword bit."""
    image_bits = np.asarray(image_bits, dtype=np.uint8)
    if reads is None:
        channel_llr = np.zeros(image_bits.size, dtype=np.int64)
    else:
        table = np.array(three_sense_fields(word), dtype=np.int64)
        pattern = (np.asarray(reads[0], dtype=np.int64) + 2 * np.asarray(reads[1], dtype=np.int64)
                   + 4 * np.asarray(reads[2], dtype=np.int64))
        channel_llr = table[pattern]
    return combine_llr(channel_llr, image_bits[:channel_llr.size], weight)


# accumulators

class Accumulator:
    """One accumulator: two copies of 76 words, the current one, and the state in flops."""

    def __init__(self):
        self.copies = [np.zeros((ACC_WORDS, WORD_BITS), dtype=np.uint8) for _ in range(2)]
        # words of each copy that a stream wrote since the accumulator was opened
        self.written = [0, 0]
        self.current = 0
        self.serial = 0
        self.reset()

    def reset(self):
        self.open = False
        self.fresh = True
        self.words = 0
        self.added = 0
        self.failed = 0
        self.lost = 0

    def start(self):
        self.open = True
        self.fresh = True
        self.words = 0
        self.added = self.failed = self.lost = 0
        self.written = [0, 0]

    def counts(self):
        return self.added, self.failed, self.lost

    def image(self):
        """Words 0 to words - 1 of the image, zero while fresh."""
        if self.fresh:
            return np.zeros((0, WORD_BITS), dtype=np.uint8)
        return self.copies[self.current][:self.words].copy()

    def read_word(self, index):
        """A word of the image as a combining load reads it, None where it is undefined."""
        if self.fresh:
            return np.zeros(WORD_BITS, dtype=np.uint8)
        if index >= self.words:
            return None
        return self.copies[self.current][index].copy()

    def image_bits(self, n):
        """The first n bits of the image; a read past the word count is undefined."""
        if self.fresh:
            return np.zeros(n, dtype=np.uint8)
        if words_of(n) > self.words:
            raise ValueError("a read past the word count is undefined")
        return self.copies[self.current].reshape(-1)[:n].copy()

    def raise_count(self, record):
        if record == RECORD_ADDED:
            self.added = min(self.added + 1, COUNT_MAX)
        elif record == RECORD_FAILED:
            self.failed = min(self.failed + 1, COUNT_MAX)
        else:
            self.lost = min(self.lost + 1, COUNT_MAX)


class Verdict:
    """What kyl_parity did with one member stream."""

    def __init__(self, committed, record, reason):
        self.committed = committed
        self.record = record
        self.reason = reason

    def __repr__(self):
        return f"{'commit' if self.committed else 'drop'} ({self.reason})"


class ParityModel:
    """The four accumulators, the record of every member job, the open flags and live counts of
    the job table, and the parity counters."""

    def __init__(self):
        self.accs = [Accumulator() for _ in range(NUM_ACC)]
        self.reset()

    def reset(self):
        for acc in self.accs:
            acc.reset()
        self.records = {}
        self.commits_of = {}
        self.members = [0] * NUM_ACC
        self.combine = [False] * NUM_ACC
        self.commits = 0
        self.drops = 0

    def copy(self):
        return copy.deepcopy(self)

    # registers
    def open_refusal(self, acc, pending=()):
        """Reason a PAR_OPEN or PAR_CLOSE of acc is refused, or None. pending holds the
        accumulators named as member or combine by a submission in its check cycle."""
        if self.members[acc] or self.combine[acc]:
            return "a live job names the accumulator"
        if acc in pending:
            return "a submission naming the accumulator is in its check cycle"
        return None

    def open(self, acc):
        self.accs[acc].start()

    def close(self, acc):
        self.accs[acc].open = False

    def status(self, acc):
        a = self.accs[acc]
        return (int(a.open) | int(a.fresh) << 1 | int(self.combine[acc]) << 2 |
                (self.members[acc] & 0xFF) << 8 | (a.words & 0x7F) << 16)

    def counts_word(self, acc):
        added, failed, lost = self.accs[acc].counts()
        return added | failed << 8 | lost << 16

    # admission
    def admission_refusal(self, role, acc, read_lost, words, map_word_value):
        """Reason the parity rules reject a job, or None; words is ceil(N / 512) of the current
        bank of the job's profile, map_word_value its map in the current LLR bank."""
        if role == ROLE_RESERVED:
            return "parity role 3"
        if read_lost and role != ROLE_COMBINE:
            return "read lost without a combine"
        if role == ROLE_NONE:
            return None
        a = self.accs[acc]
        if not a.open:
            return "accumulator closed"
        if role == ROLE_MEMBER:
            if self.combine[acc]:
                return "a combine of the accumulator is live"
            return None
        if self.members[acc]:
            return "a member of the accumulator is live"
        if self.combine[acc]:
            return "another combine of the accumulator is live"
        if a.fresh:
            return "accumulator fresh"
        if a.words != words:
            return "word count differs from the profile's"
        if read_lost and self.weight(acc, map_word_value) == 0:
            return "read lost with weight 0"
        return None

    def weight(self, acc, map_word_value):
        a = self.accs[acc]
        return bound_weight(map_word_value, a.failed, a.lost)

    def admit(self, job, role, acc):
        if role == ROLE_MEMBER:
            self.members[acc] += 1
            self.records[job] = RECORD_NOTHING
        elif role == ROLE_COMBINE:
            self.combine[acc] = True

    def free(self, job, role, acc):
        """A live member or combine's record entered the completion queue: the member is counted
        by its record, whatever its status, and stops being live."""
        if role == ROLE_MEMBER:
            record = self.records.pop(job, RECORD_NOTHING)
            self.commits_of.pop(job, None)
            self.accs[acc].raise_count(record)
            self.members[acc] -= 1
            return record
        if role == ROLE_COMBINE:
            self.combine[acc] = False
        return None

    # member streams
    def stream(self, job, acc, step, bits, crc_ok, failed=False):
        """One member stream of decisions and its verdict. A stream is committed when its CRC
        passes or it belongs to the ladder's last decode, unless its words differ from the word
        count of an accumulator that is not fresh."""
        a = self.accs[acc]
        beats = to_words(bits)
        words = beats.shape[0]
        other = 1 - a.current
        base = np.zeros_like(beats) if a.fresh else a.copies[a.current][:words]
        a.copies[other][:words] = base ^ beats
        a.written[other] = max(a.written[other], words)

        if not a.fresh and words != a.words:
            self.drops += 1
            return Verdict(False, RECORD_NOTHING, "words differ from the word count")
        if not crc_ok and step != STEP_LAST:
            self.drops += 1
            return Verdict(False, RECORD_NOTHING, "CRC failed at a step the ladder goes on from")

        was_fresh = a.fresh
        a.current = other
        if a.fresh:
            a.words = words
            a.fresh = False
        record = RECORD_ADDED if crc_ok and not failed else RECORD_FAILED
        self.records[job] = record
        self.commits_of[job] = (acc, beats, was_fresh, a.serial)
        a.serial += 1
        self.commits += 1
        return Verdict(True, record, "CRC passed" if crc_ok else "last decode of the ladder")

    def undo_commit(self, job):
        """Take back the commit of a member whose decode never happened, because a DMA error on an
        earlier write ended the job there. Exact only while no later commit followed a first one."""
        if job not in self.commits_of:
            return False
        acc, beats, was_fresh, serial = self.commits_of.pop(job)
        a = self.accs[acc]
        a.copies[a.current][:beats.shape[0]] ^= beats
        if was_fresh:
            if serial != a.serial - 1:
                raise AssertionError("a first commit taken back after later commits")
            a.fresh = True
            a.words = 0
        a.serial -= 1
        self.records[job] = RECORD_NOTHING
        self.commits -= 1
        return True
