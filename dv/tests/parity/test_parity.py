import random
from collections import deque

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from kyl_model.parity import (ACC_WORDS, NUM_ACC, ROLE_COMBINE, ROLE_MEMBER, ROLE_NONE,
                              STEP_LAST, WORD_BITS, ParityModel)

CLOCK_PERIOD_NS = 2.5
WORDS_BITS = 7
COUNT_BITS = 8
NUM_JOBS = 128
STREAM_QUEUE = 16
CHECK_CRC_BIT = 32
WATCHDOG_CYCLES = 200_000


class Stream:
    """One stream on the decoded-data stream, and what the testbench does around it."""

    def __init__(self, job, role, acc, step, failed, beats, crc_ok, free_delay=None):
        self.job = job
        self.role = role
        self.acc = acc
        self.step = step
        self.failed = failed
        self.beats = list(beats)
        self.crc_ok = crc_ok
        self.free_delay = free_delay
        self.first_cycle = None
        self.last_cycle = None
        self.verdict = None

    @property
    def member(self):
        return self.role == ROLE_MEMBER

    def header(self):
        return (self.job << 10) | (self.step << 5) | (int(self.failed) << 4) | \
            (self.role << 2) | self.acc

    def bits(self):
        raw = b"".join(beat.to_bytes(WORD_BITS // 8, "little") for beat in self.beats)
        return np.unpackbits(np.frombuffer(raw, dtype=np.uint8), bitorder="little")


def word_value(bits):
    return int.from_bytes(np.packbits(bits, bitorder="little").tobytes(), "little")


def field(value, index, bits):
    return (value >> (index * bits)) & ((1 << bits) - 1)


class Bench:
    """Drives kyl_parity as the output arbiter, the post-decode check, the write master, the job
    table and the LLR generator would, and checks every output against the model.

    Outputs are read at the falling edge of each cycle, so they are the values of that cycle, and
    the inputs set there are sampled at its end. The model takes each transaction in the cycle in
    which it takes effect in the unit.
    """

    def __init__(self, dut, rng, ready_chance=1.0, gap_chance=0.0, check_delay=(3, 12),
                 eager=False):
        self.dut = dut
        self.rng = rng
        self.ready_chance = ready_chance
        self.gap_chance = gap_chance
        self.check_delay = check_delay
        self.eager = eager
        self.reset_state()

    def reset_state(self):
        self.model = ParityModel()
        self.cycle = 0
        self.offers = deque()
        self.sending = None
        self.marked = [False] * NUM_ACC
        self.checks = deque()
        self.last_check_due = 0
        self.ended = deque()
        self.taken = deque()
        self.frees = []
        self.opens = deque()
        self.reads = deque()
        self.expected_reads = deque()
        self.out_valid_before = False
        self.out_taken_before = False
        self.last_out_take = 0
        self.last_verdict = [None] * NUM_ACC
        self.settled = 0
        self.reads_checked = 0
        self.meetings = 0
        self.free_gaps = []
        self.free_cycles = []
        self.open_cycles = []

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_PERIOD_NS, unit="ns").start())
        await self.reset()

    async def reset(self, cycles=3):
        self.idle_inputs()
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.reset_state()
        await FallingEdge(self.dut.clk)

    def idle_inputs(self):
        dut = self.dut
        for name in ("stream_valid", "stream_ready", "stream_last", "check_in_valid",
                     "check_out_ready", "free_valid", "open_valid", "rd_valid"):
            getattr(dut, name).value = 0
        dut.stream_data.value = 0
        dut.stream_hdr.value = 0
        dut.check_in_data.value = 0
        dut.free_job.value = 0
        dut.free_acc.value = 0
        dut.open_acc.value = 0
        dut.rd_acc.value = 0
        dut.rd_word.value = 0

    # stimulus

    def offer(self, stream):
        self.offers.append(stream)

    def idle(self):
        return not (self.offers or self.sending or self.checks or self.ended or self.taken or
                    self.frees or self.reads or self.expected_reads or any(self.marked) or
                    self.opens)

    def acc_busy(self, acc):
        queued = any(s.member and s.acc == acc for s in self.offers)
        sending = self.sending is not None and self.sending[0].member and \
            self.sending[0].acc == acc
        return queued or sending or self.marked[acc]

    # one cycle

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        if self.cycle > WATCHDOG_CYCLES:
            raise AssertionError(f"watchdog: {WATCHDOG_CYCLES} cycles")
        self.observe()
        self.drive()

    def observe(self):
        dut = self.dut
        cycle = self.cycle
        out_valid = int(dut.check_out_valid.value) == 1
        settle = int(dut.settle_valid.value) == 1
        commit = int(dut.evt_commit.value) == 1
        drop = int(dut.evt_drop.value) == 1
        new_offer = out_valid and (not self.out_valid_before or self.out_taken_before)

        if new_offer:
            assert self.ended and self.taken, f"cycle {cycle}: check offered with none owed"
            stream = self.ended.popleft()
            crc_ok, raw, check_cycle = self.taken.popleft()
            assert int(dut.check_out_data.value) == raw, \
                f"cycle {cycle}: check {int(dut.check_out_data.value):#x} offered, expected {raw:#x}"
            self.check_offer_cycle(stream, check_cycle)
            if stream.member:
                stream.verdict = self.model.stream(stream.job, stream.acc, stream.step,
                                                   stream.bits(), crc_ok, stream.failed)
                committed = stream.verdict.committed
                assert settle and int(dut.settle_acc.value) == stream.acc, \
                    f"cycle {cycle}: no settle of accumulator {stream.acc} with its check"
                assert commit == committed and drop == (not committed), \
                    f"cycle {cycle}: job {stream.job} commit {commit} drop {drop}, " \
                    f"expected {stream.verdict}"
                if not self.eager:
                    self.marked[stream.acc] = False
                self.last_verdict[stream.acc] = cycle - 1
                self.settled += 1
                if stream.free_delay is not None:
                    self.free_later(stream.job, stream.acc, stream.free_delay, settle=cycle)
            else:
                assert not (settle or commit or drop), \
                    f"cycle {cycle}: settle or event for a stream that is not a member"
        else:
            assert not (settle or commit or drop), \
                f"cycle {cycle}: settle or event with no new check offered"

        self.out_valid_before = out_valid
        self.out_ready_now = self.rng.random() < self.ready_chance
        self.out_taken_before = out_valid and self.out_ready_now
        if self.out_taken_before:
            self.last_out_take = cycle

        fresh = int(dut.acc_fresh.value)
        words = int(dut.acc_words.value)
        added = int(dut.acc_added.value)
        failed = int(dut.acc_failed.value)
        lost = int(dut.acc_lost.value)
        for a in range(NUM_ACC):
            acc = self.model.accs[a]
            got = (bool((fresh >> a) & 1), field(words, a, WORDS_BITS), field(added, a, COUNT_BITS),
                   field(failed, a, COUNT_BITS), field(lost, a, COUNT_BITS))
            want = (acc.fresh, acc.words, acc.added, acc.failed, acc.lost)
            assert got == want, \
                f"cycle {cycle}: accumulator {a} (fresh, words, added, failed, lost) {got}, " \
                f"expected {want}"

        # units document, Ports: the word two cycles after rd_valid
        rd_valid = int(dut.rd_data_valid.value) == 1
        if self.expected_reads and self.expected_reads[0][0] == cycle:
            _, acc_index, word, value = self.expected_reads.popleft()
            assert rd_valid, f"cycle {cycle}: no read data for accumulator {acc_index}"
            if value is not None:
                got = int(dut.rd_data.value)
                assert got == value, \
                    f"cycle {cycle}: accumulator {acc_index} word {word} reads {got:#x}, " \
                    f"expected {value:#x}"
                self.reads_checked += 1
        else:
            assert not rd_valid, f"cycle {cycle}: read data with no read"

    def check_offer_cycle(self, stream, check_cycle):
        """Units document, Stream and verdict: the verdict is made in c + 1 and the check offered
        in c + 2, unless check_out still holds an earlier check at the end of c + 1 or the stream's
        last word is still to be written. The last word of a beat in t is written at the end of
        t + 2, which a verdict in that same cycle may or may not wait for, so a member check
        taken in t + 1 may be offered a cycle later."""
        cycle = self.cycle
        earliest = max(check_cycle + 2, self.last_out_take + 1)
        slack = 1 if stream.member and check_cycle == stream.last_cycle + 1 else 0
        assert earliest <= cycle <= earliest + slack, \
            f"cycle {cycle}: check of job {stream.job} taken in cycle {check_cycle}, last beat " \
            f"in {stream.last_cycle}, check_out free from {self.last_out_take + 1}, offered " \
            f"outside {earliest} to {earliest + slack}"

    def drive(self):
        dut = self.dut
        cycle = self.cycle
        rng = self.rng

        # stream, as the arbiter grants it; the stream queue must never overflow
        if self.sending is None and len(self.ended) < STREAM_QUEUE:
            for index, stream in enumerate(self.offers):
                if not stream.member or not self.marked[stream.acc]:
                    del self.offers[index]
                    self.sending = [stream, 0]
                    if stream.member:
                        self.marked[stream.acc] = True
                    break
        beat_now = self.sending is not None and rng.random() >= self.gap_chance
        if beat_now:
            stream, word = self.sending
            last = word == len(stream.beats) - 1
            if word == 0:
                stream.first_cycle = cycle
                # interface document, When requests meet: a stream may start in its
                # accumulator's verdict cycle
                if stream.member and self.last_verdict[stream.acc] == cycle:
                    self.meetings += 1
            dut.stream_data.value = stream.beats[word]
            dut.stream_hdr.value = stream.header()
            dut.stream_last.value = int(last)
            # the output arbiter's valid and the check's ready, high together for the beat
            dut.stream_valid.value = 1
            dut.stream_ready.value = 1
            self.sending[1] += 1
            if last:
                stream.last_cycle = cycle
                self.ended.append(stream)
                delay = rng.randint(*self.check_delay)
                due = max(cycle + delay, self.last_check_due + 1)
                self.last_check_due = due
                crc = (int(stream.crc_ok) << CHECK_CRC_BIT) | rng.getrandbits(CHECK_CRC_BIT)
                self.checks.append((due, crc, stream))
                self.sending = None
        else:
            dut.stream_valid.value = int(self.sending is not None and rng.random() < 0.5)
            dut.stream_ready.value = 0
            dut.stream_last.value = rng.getrandbits(1)
            dut.stream_data.value = rng.getrandbits(WORD_BITS)
            dut.stream_hdr.value = rng.getrandbits(17)

        # check from the post-decode check
        if self.checks and self.checks[0][0] <= cycle:
            _, crc, stream = self.checks[0]
            dut.check_in_valid.value = 1
            dut.check_in_data.value = crc
            if int(dut.check_in_ready.value) == 1:
                self.checks.popleft()
                self.taken.append((stream.crc_ok, crc, cycle))
                if self.eager and stream.member:
                    # the verdict is made in the next cycle, and a stream may meet it there
                    self.marked[stream.acc] = False
        else:
            dut.check_in_valid.value = 0
            dut.check_in_data.value = rng.getrandbits(CHECK_CRC_BIT + 1)

        dut.check_out_ready.value = int(self.out_ready_now)

        # combining read, which sees the state of its own cycle; an open or free of the same
        # cycle takes effect at its end (units document, Stream and verdict)
        if self.reads and not self.acc_busy(self.reads[0][0]):
            acc, word = self.reads.popleft()
            dut.rd_valid.value = 1
            dut.rd_acc.value = acc
            dut.rd_word.value = word
            bits = self.model.accs[acc].read_word(word)
            value = None if bits is None else word_value(bits)
            self.expected_reads.append((cycle + 2, acc, word, value))
        else:
            dut.rd_valid.value = 0
            dut.rd_acc.value = rng.randrange(NUM_ACC)
            dut.rd_word.value = rng.randrange(ACC_WORDS)

        # free of a member, counted at the end of its cycle
        due = [entry for entry in self.frees if entry[0] <= cycle]
        if due:
            entry = min(due)
            self.frees.remove(entry)
            _, job, acc, settle = entry
            dut.free_valid.value = 1
            dut.free_job.value = job
            dut.free_acc.value = acc
            self.model.free(job, ROLE_MEMBER, acc)
            self.free_cycles.append((cycle, acc))
            if settle is not None:
                self.free_gaps.append(cycle - settle)
        else:
            dut.free_valid.value = 0
            dut.free_job.value = rng.randrange(NUM_JOBS)
            dut.free_acc.value = rng.randrange(NUM_ACC)

        # open, after the free of the same cycle
        if self.opens and self.opens[0][0] <= cycle and not self.acc_busy(self.opens[0][1]):
            _, acc = self.opens.popleft()
            dut.open_valid.value = 1
            dut.open_acc.value = acc
            self.model.open(acc)
            self.open_cycles.append((cycle, acc))
        else:
            dut.open_valid.value = 0
            dut.open_acc.value = rng.randrange(NUM_ACC)

    async def run_until_idle(self, extra=6):
        while not self.idle():
            await self.step()
        for _ in range(extra):
            await self.step()

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    # helpers

    def free_later(self, job, acc, delay, settle=None):
        self.frees.append((self.cycle + delay, job, acc, settle))

    def read_back(self, acc, words=None):
        count = self.model.accs[acc].words if words is None else words
        for word in range(count):
            self.reads.append((acc, word))

    def check_images(self, accs=range(NUM_ACC)):
        """Read back every word below the word count of each accumulator."""
        for acc in accs:
            self.read_back(acc)


def beats(rng, count):
    return [rng.getrandbits(WORD_BITS) for _ in range(count)]


def other_stream(rng, acc=None, words=None):
    """A stream that is not a member stream, with a check that may pass or fail."""
    return Stream(rng.randrange(NUM_JOBS), rng.choice([ROLE_NONE, ROLE_COMBINE]),
                  rng.randrange(NUM_ACC) if acc is None else acc, rng.randrange(STEP_LAST + 1),
                  False, beats(rng, words or rng.randint(1, ACC_WORDS)), rng.random() < 0.8)


class Jobs:
    """Job ids of members, each held from its offer to its free."""

    def __init__(self):
        self.free = deque(range(NUM_JOBS))

    def take(self):
        return self.free.popleft()

    def give(self, job):
        self.free.append(job)


async def settle_and_free(bench, jobs, members, delay=(1, 8)):
    """Run until every stream is judged, then free the members named in members."""
    await bench.run_until_idle()
    for job, acc in members:
        bench.free_later(job, acc, bench.rng.randint(*delay))
        jobs.give(job)
    await bench.run_until_idle()


@cocotb.test()
async def test_stream_xor(dut):
    """Committed member streams of each accumulator, among streams of other jobs."""
    rng = random.Random(11)
    bench = Bench(dut, rng, ready_chance=0.7, gap_chance=0.3, check_delay=(3, 30))
    await bench.start()
    jobs = Jobs()
    lengths = [ACC_WORDS, 38, 19, 1]
    members = []
    for _ in range(6):
        for acc in rng.sample(range(NUM_ACC), NUM_ACC):
            job = jobs.take()
            bench.offer(Stream(job, ROLE_MEMBER, acc, rng.randrange(STEP_LAST), False,
                               beats(rng, lengths[acc]), True))
            members.append((job, acc))
            if rng.random() < 0.5:
                bench.offer(other_stream(rng))
    await settle_and_free(bench, jobs, members)
    bench.check_images()
    await bench.run_until_idle()
    assert bench.settled == len(members)
    assert bench.reads_checked == sum(lengths)
    assert bench.model.commits == len(members)


@cocotb.test()
async def test_commit_and_drop(dut):
    """Passing and failing checks below and at step 16, failed streams and another length."""
    rng = random.Random(12)
    bench = Bench(dut, rng, check_delay=(4, 20))
    await bench.start()
    jobs = Jobs()
    members = []
    length = 38
    for _ in range(40):
        kind = rng.choice(["ok", "miscorrect", "last_miscorrect", "last_failed", "last_ok",
                           "long", "short"])
        acc = rng.randrange(NUM_ACC)
        job = jobs.take()
        step = STEP_LAST if kind.startswith("last") else rng.randrange(STEP_LAST)
        words = {"long": length + 1, "short": length - 1}.get(kind, length)
        crc_ok = kind in ("ok", "last_ok", "long", "short")
        bench.offer(Stream(job, ROLE_MEMBER, acc, step, kind == "last_failed", beats(rng, words),
                           crc_ok))
        members.append((job, acc))
        if rng.random() < 0.3:
            bench.offer(Stream(rng.randrange(NUM_JOBS), ROLE_NONE, acc, rng.randrange(STEP_LAST),
                               False, beats(rng, 3), False))
    await settle_and_free(bench, jobs, members)
    bench.check_images()
    await bench.run_until_idle()
    model = bench.model
    assert model.commits + model.drops == len(members)
    assert model.drops > 0 and model.commits > 0
    assert bench.reads_checked > 0


@cocotb.test()
async def test_fresh_reads(dut):
    """Reads of fresh accumulators over RAM content of earlier streams, after an open and a
    reset, and from the random start state."""
    rng = random.Random(13)
    bench = Bench(dut, rng)
    await bench.start()
    for acc in range(NUM_ACC):
        bench.read_back(acc, ACC_WORDS)
    await bench.run_until_idle()
    jobs = Jobs()
    members = []
    for _ in range(2):
        for acc in range(NUM_ACC):
            job = jobs.take()
            bench.offer(Stream(job, ROLE_MEMBER, acc, rng.randrange(STEP_LAST), False,
                               beats(rng, ACC_WORDS), True))
            members.append((job, acc))
    await settle_and_free(bench, jobs, members)
    for acc in range(NUM_ACC):
        assert not bench.model.accs[acc].fresh
        bench.opens.append((bench.cycle, acc))
    await bench.run_until_idle()
    for acc in range(NUM_ACC):
        assert bench.model.accs[acc].fresh and bench.model.accs[acc].lost == 0
        bench.read_back(acc, ACC_WORDS)
    await bench.run_until_idle()

    checked = bench.reads_checked

    # fill again, then reset with a stream and a verdict in flight
    for acc in range(NUM_ACC):
        bench.offer(Stream(jobs.take(), ROLE_MEMBER, acc, 3, False, beats(rng, ACC_WORDS), True))
    await bench.run(ACC_WORDS * 2 + 5)
    await bench.reset()
    for acc in range(NUM_ACC):
        bench.read_back(acc, ACC_WORDS)
    await bench.run_until_idle()
    assert checked + bench.reads_checked == 3 * NUM_ACC * ACC_WORDS


@cocotb.test()
async def test_counts_at_free(dut):
    """Frees of members with each record and with none, up to saturation of a count."""
    rng = random.Random(14)
    bench = Bench(dut, rng, ready_chance=0.8, check_delay=(3, 10))
    await bench.start()
    jobs = Jobs()
    for _ in range(3):
        members = []
        for _ in range(60):
            acc = rng.randrange(NUM_ACC)
            job = jobs.take()
            members.append((job, acc))
            kind = rng.choice(["added", "failed", "miscorrect", "none"])
            if kind == "none":
                continue
            step = STEP_LAST if kind == "failed" else rng.randrange(STEP_LAST)
            bench.offer(Stream(job, ROLE_MEMBER, acc, step,
                               kind == "failed" and rng.random() < 0.5, beats(rng, 19),
                               kind == "added"))
        await settle_and_free(bench, jobs, members, delay=(1, 3))

    # lost members of accumulator 2 past the count's limit, one free a cycle
    for index in range(300):
        bench.free_later(jobs.free[index % NUM_JOBS], 2, 1 + index)
    await bench.run_until_idle()
    assert bench.model.accs[2].lost == 255


@cocotb.test()
async def test_verdict_meets_stream(dut):
    """The next member stream of an accumulator in the cycle of its verdict, and streams of
    other accumulators and other jobs passing in that cycle."""
    rng = random.Random(15)
    bench = Bench(dut, rng, eager=True, check_delay=(3, 6))
    await bench.start()
    jobs = Jobs()
    members = []
    for _ in range(12):
        for acc in (0, 0, 1):
            job = jobs.take()
            bench.offer(Stream(job, ROLE_MEMBER, acc, rng.randrange(STEP_LAST), False,
                               beats(rng, 4), rng.random() < 0.8))
            members.append((job, acc))
        bench.offer(Stream(rng.randrange(NUM_JOBS), ROLE_NONE, 3, 0, False, beats(rng, 2), True))
    await settle_and_free(bench, jobs, members)
    bench.check_images((0, 1))
    await bench.run_until_idle()
    assert bench.settled == len(members)
