"""Reference of the parity accumulators, from the interface document (Cross-page parity) and the
units document (Cross-page parity, Stream and verdict)."""

from collections import deque

NUM_ACC = 4
ACC_WORDS = 76
COUNT_MAX = 255
STEP_SOFT = 16

NOTHING, ADDED, FAILED = 0, 1, 2
NONE, MEMBER, COMBINE = 0, 1, 2


class Stream:
    def __init__(self, job, role, acc, step, failed, beats):
        self.job = job
        self.role = role
        self.acc = acc
        self.step = step
        self.failed = failed
        self.beats = list(beats)

    @property
    def member(self):
        return self.role == MEMBER


class Accumulator:
    def __init__(self):
        self.image = [0] * ACC_WORDS
        self.fresh = True
        self.words = 0
        self.added = 0
        self.failed = 0
        self.lost = 0

    def read(self, word):
        """The word of the image, or None where the specification leaves it undefined."""
        return 0 if self.fresh else self.image[word]


class ParityModel:
    """Accumulators, records and the order of streams and checks.

    Streams enter in the order of their last beats and checks in the order of their handshakes,
    and the n-th check judges the n-th stream.
    """

    def __init__(self):
        self.acc = [Accumulator() for _ in range(NUM_ACC)]
        self.record = {}
        self.streams = deque()
        self.checks = deque()
        self.commits = 0
        self.drops = 0

    def stream_ended(self, stream):
        self.streams.append(stream)

    def check_taken(self, crc_ok, raw):
        self.checks.append((crc_ok, raw))

    def verdict(self):
        """Judge the oldest stream with the oldest check; returns (stream, raw check, committed)."""
        stream = self.streams.popleft()
        crc_ok, raw = self.checks.popleft()
        if not stream.member:
            return stream, raw, None
        acc = self.acc[stream.acc]
        length_ok = acc.fresh or acc.words == len(stream.beats)
        commit = length_ok and (crc_ok or stream.step == STEP_SOFT)
        if commit:
            for word, beat in enumerate(stream.beats):
                acc.image[word] = acc.read(word) ^ beat
            # the copy written holds no word past the stream
            for word in range(len(stream.beats), ACC_WORDS):
                acc.image[word] = None
            if acc.fresh:
                acc.words = len(stream.beats)
            acc.fresh = False
            self.record[stream.job] = ADDED if crc_ok and not stream.failed else FAILED
            self.commits += 1
        else:
            self.drops += 1
        return stream, raw, commit

    def free(self, job, acc_index):
        acc = self.acc[acc_index]
        kind = self.record.pop(job, NOTHING)
        if kind == ADDED:
            acc.added = min(acc.added + 1, COUNT_MAX)
        elif kind == FAILED:
            acc.failed = min(acc.failed + 1, COUNT_MAX)
        else:
            acc.lost = min(acc.lost + 1, COUNT_MAX)

    def open(self, acc_index):
        acc = self.acc[acc_index]
        acc.fresh = True
        acc.words = 0
        acc.added = acc.failed = acc.lost = 0
