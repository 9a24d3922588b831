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
    the inputs set there are sampled at its end. The model takes a verdict when its check is
    offered, a cycle after the verdict took effect, and a free, an open or a read in the cycle
    that drives it, the read ahead of the others because they take effect at the cycle's end.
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
        self.first_beat = [None] * NUM_ACC
        self.settled = 0
        self.reads_checked = 0
        self.meetings = 0
        self.verdict_cycles = set()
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
            offered = int(dut.check_out_data.value)
            assert offered == raw, f"cycle {cycle}: check {offered:#x} offered, expected {raw:#x}"
            self.check_offer_cycle(stream, check_cycle)
            if stream.member:
                stream.verdict = self.model.stream(stream.job, stream.acc, stream.step,
                                                   stream.bits(), crc_ok, stream.failed)
                committed = stream.verdict.committed
                if committed:
                    self.verdict_cycles.add(cycle - 1)
                assert settle and int(dut.settle_acc.value) == stream.acc, \
                    f"cycle {cycle}: no settle of accumulator {stream.acc} with its check"
                assert commit == committed and drop == (not committed), \
                    f"cycle {cycle}: job {stream.job} commit {commit} drop {drop}, " \
                    f"expected {stream.verdict}"
                if not self.eager:
                    self.marked[stream.acc] = False
                # the next stream of the accumulator may start in the verdict cycle
                # (Kyllini-LDPC interface, section When requests meet)
                if self.first_beat[stream.acc] == cycle - 1:
                    self.meetings += 1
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

        # the word two cycles after rd_valid (Kyllini-LDPC units, section Ports)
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
        """The verdict is made in c + 1 and the check offered in c + 2, unless check_out still
        holds an earlier check at the end of c + 1 or the stream's last word is still to be
        written (Kyllini-LDPC units, section Stream and verdict). The last word of a beat in t is
        written at the end of t + 2, and the rule does not say whether a verdict in that same
        cycle waits for it, so a member check taken in t + 1 may be offered a cycle later."""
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
            if word == 0 and stream.member:
                self.first_beat[stream.acc] = cycle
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
            # valid or ready alone, never both
            valid = self.sending is not None and rng.random() < 0.5
            dut.stream_valid.value = int(valid)
            dut.stream_ready.value = int(not valid and rng.random() < 0.5)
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

        # combining read
        # The read sees the accumulator of its own cycle, since an open of that cycle takes
        # effect at its end (Kyllini-LDPC units, section Stream and verdict).
        if self.reads and not self.acc_busy(self.reads[0][0]) and self.reads[0][2] <= cycle:
            acc, word, _ = self.reads.popleft()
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

        # free of a member
        due = [entry for entry in self.frees if entry[0] <= cycle]
        freed = None
        if due:
            entry = min(due)
            self.frees.remove(entry)
            _, job, acc, settle = entry
            dut.free_valid.value = 1
            dut.free_job.value = job
            dut.free_acc.value = acc
            self.model.free(job, ROLE_MEMBER, acc)
            self.free_cycles.append((cycle, acc))
            freed = acc
            if settle is not None:
                self.free_gaps.append(cycle - settle)
        else:
            dut.free_valid.value = 0
            dut.free_job.value = rng.randrange(NUM_JOBS)
            dut.free_acc.value = rng.randrange(NUM_ACC)

        # open
        # An open follows the free of its accumulator's last member by two cycles at the least
        # (Kyllini-LDPC interface, section When requests meet), so the unit never sees both in
        # one cycle and does not define the outcome.
        if self.opens and self.opens[0][0] <= cycle and not self.acc_busy(self.opens[0][1]) \
                and self.opens[0][1] != freed:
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

    def read_back(self, acc, words=None, at=0):
        count = self.model.accs[acc].words if words is None else words
        for word in range(count):
            self.reads.append((acc, word, at))

    def check_images(self, accs=range(NUM_ACC)):
        """Read back every word below the word count of each accumulator."""
        for acc in accs:
            self.read_back(acc)


def seeded(name):
    return random.Random(f"{cocotb.RANDOM_SEED}:{name}")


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
    rng = seeded("stream_xor")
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
    rng = seeded("commit_and_drop")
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
    rng = seeded("fresh_reads")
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
    rng = seeded("counts_at_free")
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

    # added and failed members of accumulator 3 past the limit
    bench.opens.append((bench.cycle, 3))
    await bench.run_until_idle()
    for _ in range(12):
        members = []
        for index in range(50):
            job = jobs.take()
            bench.offer(Stream(job, ROLE_MEMBER, 3, STEP_LAST, False, beats(rng, 1),
                               index % 2 == 0))
            members.append((job, 3))
        await settle_and_free(bench, jobs, members, delay=(0, 2))
    assert bench.model.accs[3].counts() == (255, 255, 0)


@cocotb.test()
async def test_verdict_meets_stream(dut):
    """The next member stream of an accumulator in the cycle of its verdict, and streams of
    other accumulators and other jobs passing in that cycle."""
    rng = seeded("verdict_meets_stream")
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


@cocotb.test()
async def test_verdict_and_stream_in_one_cycle(dut):
    """The first beat of the next member stream of an accumulator in the very cycle of the
    previous stream's commit or drop, for streams of 1, 2, 9 and 76 words, with reads of the
    other accumulators beside them, and streams of other accumulators and other jobs granted
    while a verdict is pending."""
    rng = seeded("verdict_and_stream_in_one_cycle")
    bench = Bench(dut, rng, eager=True, check_delay=(3, 3))
    await bench.start()
    jobs = Jobs()
    lengths = [1, 2, 9, ACC_WORDS]
    runs = 10
    for acc in range(NUM_ACC):
        # reads of the other accumulators pass beside the streams
        for other in range(NUM_ACC):
            if other != acc:
                bench.read_back(other, bench.model.accs[other].words or 8)
        members = []
        for index in range(runs):
            job = jobs.take()
            step = rng.choice([rng.randrange(STEP_LAST), STEP_LAST])
            bench.offer(Stream(job, ROLE_MEMBER, acc, step, False, beats(rng, lengths[acc]),
                               index == 0 or rng.random() < 0.7))
            members.append((job, acc))
        await settle_and_free(bench, jobs, members)
        bench.check_images([acc])
        await bench.run_until_idle()
    assert bench.meetings == NUM_ACC * (runs - 1)

    # other streams pass while the member streams of accumulator 1 wait for their verdicts
    members = []
    for _ in range(runs):
        for acc in (1, 2):
            job = jobs.take()
            bench.offer(Stream(job, ROLE_MEMBER, acc, 0, False, beats(rng, lengths[acc]), True))
            members.append((job, acc))
        bench.offer(other_stream(rng, acc=1, words=1))
    await settle_and_free(bench, jobs, members)
    bench.check_images((1, 2))
    await bench.run_until_idle()
    assert bench.model.commits + bench.model.drops == NUM_ACC * runs + 2 * runs


@cocotb.test()
async def test_back_to_back_streams(dut):
    """Member streams of one accumulator granted in the cycle of each settle pulse, checks one or
    two cycles after the last beat so that the verdict meets the write of the last word, and
    streams that are not member streams naming the same accumulator back to back between them."""
    rng = seeded("back_to_back_streams")
    bench = Bench(dut, rng, check_delay=(1, 2))
    await bench.start()
    jobs = Jobs()
    members = []
    for index in range(40):
        job = jobs.take()
        step = rng.choice([3, 9, STEP_LAST])
        crc_ok = index == 0 or rng.random() < 0.6
        bench.offer(Stream(job, ROLE_MEMBER, 1, step, step == STEP_LAST and not crc_ok,
                           beats(rng, 6), crc_ok))
        members.append((job, 1))
        for _ in range(rng.randint(0, 2)):
            bench.offer(other_stream(rng, acc=1, words=rng.randint(1, 3)))
    await settle_and_free(bench, jobs, members, delay=(0, 2))
    bench.check_images([1])
    await bench.run_until_idle()
    assert bench.settled == len(members) and bench.model.drops > 0


@cocotb.test()
async def test_four_accumulators_interleaved(dut):
    """Member streams of the four accumulators in turn, each granted while the verdicts of the
    others are pending, with streams of other jobs between them and check_out held back at
    random, then with checks late enough to fill the stream queue."""
    rng = seeded("four_accumulators_interleaved")
    bench = Bench(dut, rng, ready_chance=0.6, gap_chance=0.1, check_delay=(8, 14))
    await bench.start()
    jobs = Jobs()
    lengths = [3, 5, 1, 8]
    members = []
    for _ in range(12):
        for acc in range(NUM_ACC):
            job = jobs.take()
            bench.offer(Stream(job, ROLE_MEMBER, acc, rng.choice([0, 7, STEP_LAST]),
                               False, beats(rng, lengths[acc]), rng.random() < 0.75))
            members.append((job, acc))
            for _ in range(rng.randint(0, 3)):
                bench.offer(other_stream(rng, words=1))
    marked_most = 0
    queue_most = 0
    while not bench.idle():
        await bench.step()
        marked_most = max(marked_most, sum(bench.marked))
        queue_most = max(queue_most, len(bench.ended))
    for job, acc in members:
        bench.free_later(job, acc, rng.randint(1, 40))
    await bench.run_until_idle()
    bench.check_images()
    await bench.run_until_idle()
    assert marked_most == NUM_ACC and queue_most >= 8
    assert bench.settled == len(members)

    # a full stream queue, with checks 40 cycles late
    bench.check_delay = (40, 40)
    members = []
    for _ in range(4):
        for acc in range(NUM_ACC):
            job = jobs.take()
            bench.offer(Stream(job, ROLE_MEMBER, acc, 0, False, beats(rng, lengths[acc]), True))
            members.append((job, acc))
            for _ in range(4):
                bench.offer(other_stream(rng, words=1))
    queue_most = 0
    while not bench.idle():
        await bench.step()
        queue_most = max(queue_most, len(bench.ended))
    await settle_and_free(bench, jobs, members)
    bench.check_images()
    await bench.run_until_idle()
    assert queue_most == STREAM_QUEUE


@cocotb.test()
async def test_last_decode_commits_failed_crc(dut):
    """Members whose earlier steps' streams fail their CRC and are dropped, and whose step-16
    stream is committed with a failing CRC (a zero-syndrome miscorrection, or a failed decode
    streamed with failed set) or a passing one; each is counted at its free by that record."""
    rng = seeded("last_decode_commits_failed_crc")
    bench = Bench(dut, rng, ready_chance=0.8, check_delay=(3, 12))
    await bench.start()
    jobs = Jobs()
    kinds = ["miscorrect", "failed", "ok", "failed_crc_ok"] * 8
    rng.shuffle(kinds)
    expected = [[0, 0, 0] for _ in range(NUM_ACC)]
    earlier = 0
    for kind in kinds:
        job = jobs.take()
        acc = rng.randrange(NUM_ACC)
        steps = sorted(rng.sample(range(STEP_LAST), rng.randint(1, 3)))
        earlier += len(steps)
        for step in steps:
            bench.offer(Stream(job, ROLE_MEMBER, acc, step, False, beats(rng, 12), False))
        crc_ok = kind in ("ok", "failed_crc_ok")
        failed = kind in ("failed", "failed_crc_ok")
        bench.offer(Stream(job, ROLE_MEMBER, acc, STEP_LAST, failed, beats(rng, 12), crc_ok,
                           free_delay=rng.randint(0, 6)))
        expected[acc][0 if kind == "ok" else 1] += 1
        if rng.random() < 0.5:
            bench.offer(other_stream(rng))
    await bench.run_until_idle()
    bench.check_images()
    await bench.run_until_idle()

    # committed whatever the CRC at step 16, dropped below it
    # (Kyllini-LDPC interface, section Members)
    model = bench.model
    assert model.commits == len(kinds) and model.drops == earlier
    for acc in range(NUM_ACC):
        assert model.accs[acc].counts() == tuple(expected[acc]), acc
    assert 0 in bench.free_gaps


@cocotb.test()
async def test_counts_follow_record_at_free(dut):
    """Members committed added or failed, members whose only stream was dropped, and members
    with no stream, freed from the settle cycle itself to 40 cycles later, with frees of every
    accumulator in consecutive cycles; a second free of a job finds its record cleared."""
    rng = seeded("counts_follow_record_at_free")
    bench = Bench(dut, rng, ready_chance=0.9, check_delay=(3, 8))
    await bench.start()
    jobs = Jobs()
    expected = [[0, 0, 0] for _ in range(NUM_ACC)]
    again = []
    for index in range(90):
        job = jobs.take()
        acc = rng.randrange(NUM_ACC)
        kind = rng.choice(["added", "failed", "dropped", "none"])
        delay = index % 6 if index < 60 else rng.randint(6, 40)
        if kind == "none":
            bench.free_later(job, acc, rng.randint(1, 200))
        else:
            step = STEP_LAST if kind == "failed" else rng.randrange(STEP_LAST)
            bench.offer(Stream(job, ROLE_MEMBER, acc, step, False, beats(rng, 7),
                               kind == "added", free_delay=delay))
        expected[acc][{"added": 0, "failed": 1}.get(kind, 2)] += 1
        if kind in ("added", "failed") and len(again) < 8:
            again.append((job, acc))
    await bench.run_until_idle()
    for acc in range(NUM_ACC):
        assert bench.model.accs[acc].counts() == tuple(expected[acc]), acc

    # records were cleared by the first free
    for index, (job, acc) in enumerate(again):
        bench.free_later(job, acc, 1 + index)
        expected[acc][2] += 1
    await bench.run_until_idle()
    for acc in range(NUM_ACC):
        assert bench.model.accs[acc].counts() == tuple(expected[acc]), acc
    assert set(range(6)) <= set(bench.free_gaps)
    assert any(cycle in bench.verdict_cycles for cycle, _ in bench.free_cycles)
    adjacent = [later[1] != earlier[1] and later[0] == earlier[0] + 1
                for earlier, later in zip(bench.free_cycles, bench.free_cycles[1:])]
    assert sum(adjacent) > 10


@cocotb.test()
async def test_stream_of_another_length(dut):
    """Streams of more and fewer words than the word count of an accumulator that is not fresh,
    dropped with a passing CRC and at step 16; the first commit after an open, of any length,
    sets the word count, and a drop into a fresh accumulator sets nothing."""
    rng = seeded("stream_of_another_length")
    bench = Bench(dut, rng, ready_chance=0.8, check_delay=(3, 10))
    await bench.start()
    jobs = Jobs()
    counts = [ACC_WORDS, 1, 40, 10]
    for rounds in range(2):
        members = []
        for acc in range(NUM_ACC):
            # a drop into the fresh accumulator, then its first commit
            job = jobs.take()
            bench.offer(Stream(job, ROLE_MEMBER, acc, 4, False,
                               beats(rng, rng.randint(1, ACC_WORDS)), False))
            members.append((job, acc))
            job = jobs.take()
            bench.offer(Stream(job, ROLE_MEMBER, acc, 0, False, beats(rng, counts[acc]), True))
            members.append((job, acc))
            for _ in range(6):
                words = rng.choice([counts[acc] - 1, counts[acc] + 1, 1, ACC_WORDS,
                                    rng.randint(1, ACC_WORDS)])
                words = min(max(words, 1), ACC_WORDS)
                step, crc_ok = rng.choice([(2, True), (STEP_LAST, False), (STEP_LAST, True)])
                job = jobs.take()
                failed = step == STEP_LAST and not crc_ok and rng.random() < 0.5
                bench.offer(Stream(job, ROLE_MEMBER, acc, step, failed, beats(rng, words),
                                   crc_ok))
                members.append((job, acc))
                if rng.random() < 0.5:
                    job = jobs.take()
                    bench.offer(Stream(job, ROLE_MEMBER, acc, 1, False, beats(rng, counts[acc]),
                                       True))
                    members.append((job, acc))
        await settle_and_free(bench, jobs, members)
        for acc in range(NUM_ACC):
            assert bench.model.accs[acc].words == counts[acc]
        bench.check_images()
        await bench.run_until_idle()
        for acc in range(NUM_ACC):
            bench.opens.append((bench.cycle, acc))
        await bench.run_until_idle()
        rng.shuffle(counts)
    assert bench.model.drops > 20


@cocotb.test()
async def test_open_around_frees(dut):
    """Opens of an accumulator from two cycles before to two cycles after a free of its member,
    opens of the other accumulators in the cycle of the free, and an open between a member's
    commit and its free, which counts the member into the fresh counts."""
    rng = seeded("open_around_frees")
    bench = Bench(dut, rng)
    await bench.start()
    jobs = Jobs()
    cases = 0
    for acc in range(NUM_ACC):
        for offset in (-2, -1, 1, 2):
            job = jobs.take()
            step = rng.choice([0, STEP_LAST])
            bench.offer(Stream(job, ROLE_MEMBER, acc, step, False, beats(rng, 4),
                               step == 0 or rng.random() < 0.5))
            await bench.run_until_idle()
            assert not bench.model.accs[acc].fresh
            at = bench.cycle + 4
            bench.free_later(job, acc, 4)
            jobs.give(job)
            other = rng.choice([index for index in range(NUM_ACC) if index != acc])
            bench.opens.extend(sorted([(at + offset, acc), (at, other)]))
            await bench.run_until_idle()
            assert (at, acc) in bench.free_cycles and (at + offset, acc) in bench.open_cycles
            cases += 1

    # a record survives the open of its accumulator
    for acc in range(NUM_ACC):
        job = jobs.take()
        bench.offer(Stream(job, ROLE_MEMBER, acc, STEP_LAST, False, beats(rng, 4), acc % 2 == 0))
        await bench.run_until_idle()
        bench.opens.append((bench.cycle + 1, acc))
        bench.free_later(job, acc, 5)
        jobs.give(job)
        await bench.run_until_idle()
        assert bench.model.accs[acc].counts() == ((1, 0, 0) if acc % 2 == 0 else (0, 1, 0))
    assert cases == NUM_ACC * 4


@cocotb.test()
async def test_reset_mid_stream(dut):
    """Reset during a member stream's beats, between its last beat and its check, between the
    check and its offer, and while check_out holds it; afterwards every accumulator is fresh
    with zero counts, records are cleared, and the next stream pairs with the next check."""
    rng = seeded("reset_mid_stream")
    bench = Bench(dut, rng, ready_chance=0.5, check_delay=(4, 8))
    await bench.start()
    jobs = Jobs()
    for offset in range(0, 36, 2):
        acc = offset // 2 % NUM_ACC
        first = jobs.take()
        bench.offer(Stream(first, ROLE_MEMBER, acc, 0, False, beats(rng, 12), True))
        await bench.run_until_idle()
        assert bench.model.accs[acc].added == 0 and not bench.model.accs[acc].fresh

        bench.offer(Stream(jobs.take(), ROLE_MEMBER, acc, 0, False, beats(rng, 12), True))
        bench.offer(other_stream(rng, words=3))
        await bench.run(offset + 1)
        await bench.reset(cycles=1 + offset % 3)

        # the record of the first member went with the reset, so it is counted lost
        bench.free_later(first, acc, 2)
        job = jobs.take()
        bench.offer(Stream(job, ROLE_MEMBER, acc, 5, False, beats(rng, 7), True))
        bench.free_later(job, acc, 40)
        await bench.run_until_idle()
        assert bench.model.accs[acc].counts() == (1, 0, 1)
        bench.check_images([acc])
        for other in range(NUM_ACC):
            if other != acc:
                bench.read_back(other, 3)
        await bench.run_until_idle()
        jobs = Jobs()


@cocotb.test()
async def test_fresh_combining_read(dut):
    """Combining reads of fresh accumulators: from the start state, after an open over a whole
    image, after a dropped stream into a fresh accumulator, and in the cycles around an open,
    where a read made in the open's cycle or before it returns the old image."""
    rng = seeded("fresh_combining_read")
    bench = Bench(dut, rng)
    await bench.start()
    for acc in range(NUM_ACC):
        bench.read_back(acc, ACC_WORDS)
    await bench.run_until_idle()

    # a dropped stream writes the other copy and leaves the accumulator fresh
    jobs = Jobs()
    for acc in range(NUM_ACC):
        bench.offer(Stream(jobs.take(), ROLE_MEMBER, acc, 6, False, beats(rng, ACC_WORDS), False))
    await bench.run_until_idle()
    for acc in range(NUM_ACC):
        assert bench.model.accs[acc].fresh
        bench.read_back(acc, ACC_WORDS)
    await bench.run_until_idle()

    for acc in range(NUM_ACC):
        bench.offer(Stream(jobs.take(), ROLE_MEMBER, acc, 0, False, beats(rng, ACC_WORDS), True))
    await bench.run_until_idle()
    for acc in range(NUM_ACC):
        at = bench.cycle + 4
        bench.opens.append((at, acc))
        for offset in range(-3, 4):
            bench.reads.append((acc, rng.randrange(ACC_WORDS), at + offset))
        await bench.run_until_idle()
        assert (at, acc) in bench.open_cycles
        bench.read_back(acc, ACC_WORDS)
        await bench.run_until_idle()
    assert bench.reads_checked == 3 * NUM_ACC * ACC_WORDS + 7 * NUM_ACC


@cocotb.test()
async def test_random_traffic(dut):
    """Members of random ladders (dropped streams below step 16, then a last stream that passes
    its CRC or belongs to step 16, sometimes of another length) into random accumulators, freed
    once their streams are judged, opens of accumulators with no live member, reads of those
    accumulators, and streams of other jobs, for 4,000 cycles."""
    rng = seeded("random_traffic")
    bench = Bench(dut, rng, ready_chance=0.7, gap_chance=0.2, check_delay=(1, 20))
    await bench.start()
    jobs = Jobs()
    live = {}
    words = [None] * NUM_ACC

    def judged(job):
        return not any(s.job == job and s.member for s in bench.offers) and \
            not (bench.sending and bench.sending[0].job == job) and \
            not any(s.job == job and s.member for s in bench.ended)

    for _ in range(4000):
        await bench.step()
        opening = {acc for _, acc in bench.opens}
        if rng.random() < 0.025 and jobs.free and len(opening) < NUM_ACC:
            acc = rng.choice([acc for acc in range(NUM_ACC) if acc not in opening])
            job = jobs.take()
            count = words[acc] or rng.choice([rng.randint(1, 12)] * 3 + [ACC_WORDS])
            if rng.random() < 0.1:
                count = rng.randint(1, 12)
            words[acc] = words[acc] or count
            last = rng.choice([rng.randrange(STEP_LAST), STEP_LAST])
            for step in sorted(rng.sample(range(last), min(last, rng.randint(0, 2)))):
                bench.offer(Stream(job, ROLE_MEMBER, acc, step, False, beats(rng, count), False))
            crc_ok = last < STEP_LAST or rng.random() < 0.5
            bench.offer(Stream(job, ROLE_MEMBER, acc, last, last == STEP_LAST and not crc_ok,
                               beats(rng, count), crc_ok))
            live[job] = acc
        if rng.random() < 0.05:
            bench.offer(other_stream(rng, words=rng.randint(1, 6)))
        if rng.random() < 0.2 and live:
            job = rng.choice(list(live))
            if judged(job):
                bench.free_later(job, live.pop(job), rng.randint(0, 5))
                jobs.give(job)
        # accumulators that may be opened or read
        freed = {acc for _, _, acc, _ in bench.frees} | \
            {acc for cycle, acc in bench.free_cycles if cycle >= bench.cycle - 1}
        idle = [acc for acc in range(NUM_ACC) if acc not in live.values() and acc not in freed
                and not bench.acc_busy(acc)]
        if rng.random() < 0.01 and idle:
            acc = rng.choice(idle)
            bench.opens.append((bench.cycle + rng.randint(0, 3), acc))
            words[acc] = None
        if rng.random() < 0.2 and idle and not bench.reads:
            acc = rng.choice(idle)
            bench.reads.append((acc, rng.randrange(bench.model.accs[acc].words or ACC_WORDS),
                                0))
    await bench.run_until_idle()
    for job, acc in live.items():
        bench.free_later(job, acc, 1)
    await bench.run_until_idle()
    assert bench.model.commits > 40 and bench.model.drops > 40 and bench.reads_checked > 40
