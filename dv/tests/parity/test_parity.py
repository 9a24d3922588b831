import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from parity_model import ACC_WORDS, COMBINE, MEMBER, NONE, NUM_ACC, STEP_SOFT, ParityModel, Stream

CLOCK_PERIOD_NS = 2.5
BEAT_BITS = 512
WORDS_BITS = 7
COUNT_BITS = 8
NUM_JOBS = 128
CHECK_CRC_BIT = 32
WATCHDOG_CYCLES = 200_000


def pack_hdr(stream):
    return (stream.job << 10) | (stream.step << 5) | (int(stream.failed) << 4) | \
        (stream.role << 2) | stream.acc


def field(value, index, bits):
    return (value >> (index * bits)) & ((1 << bits) - 1)


class Bench:
    """Drives kyl_parity as the output arbiter, the post-decode check, the write master, the job
    table and the LLR generator would, and checks every output against the reference.

    Outputs are read at the falling edge of each cycle, so they are the values of that cycle, and
    the inputs set there are sampled at its end.
    """

    def __init__(self, dut, rng, ready_chance=1.0, gap_chance=0.0, check_delay=(3, 12),
                 exact=False, eager=False):
        self.dut = dut
        self.rng = rng
        self.ready_chance = ready_chance
        self.gap_chance = gap_chance
        self.check_delay = check_delay
        self.exact = exact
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
        self.check_cycles = deque()
        self.frees = deque()
        self.opens = deque()
        self.reads = deque()
        self.expected_reads = deque()
        self.out_valid_before = False
        self.out_taken_before = False
        self.live_members = set()
        self.settled = 0
        self.reads_checked = 0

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

    def offer(self, stream, crc_ok):
        self.offers.append((stream, crc_ok))
        if stream.member:
            self.live_members.add((stream.job, stream.acc))

    def idle(self):
        return not (self.offers or self.sending or self.checks or self.model.streams or
                    self.model.checks or self.frees or self.reads or self.expected_reads or
                    any(self.marked) or self.opens)

    def acc_busy(self, acc):
        queued = any(s.member and s.acc == acc for s, _ in self.offers)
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
            check_cycle = self.check_cycles.popleft()
            stream, raw, committed = self.model.verdict()
            assert int(dut.check_out_data.value) == raw, \
                f"cycle {cycle}: check {int(dut.check_out_data.value):#x} offered, expected {raw:#x}"
            if self.exact:
                assert cycle == check_cycle + 2, \
                    f"cycle {cycle}: check taken in cycle {check_cycle} offered late"
            if stream.member:
                assert settle and int(dut.settle_acc.value) == stream.acc, \
                    f"cycle {cycle}: no settle of accumulator {stream.acc} with its check"
                assert commit == committed and drop == (not committed), \
                    f"cycle {cycle}: job {stream.job} commit {commit} drop {drop}, " \
                    f"expected commit {committed}"
                if not self.eager:
                    self.marked[stream.acc] = False
                self.settled += 1
            else:
                assert not (settle or commit or drop), \
                    f"cycle {cycle}: settle or event for a stream that is not a member"
        else:
            assert not (settle or commit or drop), \
                f"cycle {cycle}: settle or event with no new check offered"

        self.out_valid_before = out_valid
        self.out_ready_now = self.rng.random() < self.ready_chance
        self.out_taken_before = out_valid and self.out_ready_now

        fresh = int(dut.acc_fresh.value)
        words = int(dut.acc_words.value)
        added = int(dut.acc_added.value)
        failed = int(dut.acc_failed.value)
        lost = int(dut.acc_lost.value)
        for a in range(NUM_ACC):
            acc = self.model.acc[a]
            got = (bool((fresh >> a) & 1), field(words, a, WORDS_BITS), field(added, a, COUNT_BITS),
                   field(failed, a, COUNT_BITS), field(lost, a, COUNT_BITS))
            want = (acc.fresh, acc.words, acc.added, acc.failed, acc.lost)
            assert got == want, \
                f"cycle {cycle}: accumulator {a} (fresh, words, added, failed, lost) {got}, " \
                f"expected {want}"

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

    def drive(self):
        dut = self.dut
        cycle = self.cycle
        rng = self.rng

        # stream, as the arbiter grants it
        if self.sending is None:
            for index, (stream, crc_ok) in enumerate(self.offers):
                if not stream.member or not self.marked[stream.acc]:
                    del self.offers[index]
                    self.sending = [stream, 0, crc_ok]
                    if stream.member:
                        self.marked[stream.acc] = True
                    break
        beat_now = self.sending is not None and rng.random() >= self.gap_chance
        if beat_now:
            stream, word, crc_ok = self.sending
            last = word == len(stream.beats) - 1
            dut.stream_data.value = stream.beats[word]
            dut.stream_hdr.value = pack_hdr(stream)
            dut.stream_last.value = int(last)
            # the output arbiter's valid and the check's ready, high together for the beat
            dut.stream_valid.value = 1
            dut.stream_ready.value = 1
            self.sending[1] += 1
            if last:
                self.model.stream_ended(stream)
                delay = rng.randint(*self.check_delay)
                due = max(cycle + delay, self.last_check_due + 1)
                self.last_check_due = due
                crc = (int(crc_ok) << CHECK_CRC_BIT) | rng.getrandbits(CHECK_CRC_BIT)
                self.checks.append((due, crc_ok, crc, stream))
                self.sending = None
        else:
            dut.stream_valid.value = int(self.sending is not None and rng.random() < 0.5)
            dut.stream_ready.value = 0
            dut.stream_last.value = rng.getrandbits(1)
            dut.stream_data.value = rng.getrandbits(BEAT_BITS)

        # check from the post-decode check
        if self.checks and self.checks[0][0] <= cycle:
            _, crc_ok, crc, stream = self.checks[0]
            dut.check_in_valid.value = 1
            dut.check_in_data.value = crc
            if int(dut.check_in_ready.value) == 1:
                self.checks.popleft()
                self.model.check_taken(crc_ok, crc)
                self.check_cycles.append(cycle)
                if self.eager and stream.member:
                    # the verdict is made in the next cycle, and a stream may meet it there
                    self.marked[stream.acc] = False
        else:
            dut.check_in_valid.value = 0
            dut.check_in_data.value = rng.getrandbits(CHECK_CRC_BIT + 1)

        dut.check_out_ready.value = int(self.out_ready_now)

        # free of a member
        if self.frees and self.frees[0][0] <= cycle:
            _, job, acc = self.frees.popleft()
            dut.free_valid.value = 1
            dut.free_job.value = job
            dut.free_acc.value = acc
            self.model.free(job, acc)
            self.live_members.discard((job, acc))
        else:
            dut.free_valid.value = 0
            dut.free_job.value = rng.randrange(NUM_JOBS)
            dut.free_acc.value = rng.randrange(NUM_ACC)

        # open
        if self.opens and self.opens[0][0] <= cycle and not self.acc_busy(self.opens[0][1]):
            _, acc = self.opens.popleft()
            dut.open_valid.value = 1
            dut.open_acc.value = acc
            self.model.open(acc)
        else:
            dut.open_valid.value = 0
            dut.open_acc.value = rng.randrange(NUM_ACC)

        # combining read
        if self.reads and not self.acc_busy(self.reads[0][0]):
            acc, word = self.reads.popleft()
            dut.rd_valid.value = 1
            dut.rd_acc.value = acc
            dut.rd_word.value = word
            self.expected_reads.append((cycle + 2, acc, word, self.model.acc[acc].read(word)))
        else:
            dut.rd_valid.value = 0
            dut.rd_acc.value = rng.randrange(NUM_ACC)
            dut.rd_word.value = rng.randrange(ACC_WORDS)

    async def run_until_idle(self, extra=6):
        while not self.idle():
            await self.step()
        for _ in range(extra):
            await self.step()

    # helpers

    def free_later(self, job, acc, delay):
        self.frees.append((self.cycle + delay, job, acc))

    def read_back(self, acc, words=None):
        count = self.model.acc[acc].words if words is None else words
        for word in range(count):
            self.reads.append((acc, word))


def beats(rng, count):
    return [rng.getrandbits(BEAT_BITS) for _ in range(count)]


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
            bench.offer(Stream(job, MEMBER, acc, rng.randrange(STEP_SOFT), False,
                               beats(rng, lengths[acc])), True)
            members.append((job, acc))
            if rng.random() < 0.5:
                bench.offer(Stream(rng.randrange(NUM_JOBS), rng.choice([NONE, COMBINE]),
                                   rng.randrange(NUM_ACC), rng.randrange(STEP_SOFT + 1),
                                   False, beats(rng, rng.randint(1, ACC_WORDS))),
                            rng.random() < 0.8)
    await settle_and_free(bench, jobs, members)
    for acc in range(NUM_ACC):
        bench.read_back(acc)
    await bench.run_until_idle()
    assert bench.settled == len(members)
    assert bench.reads_checked == sum(lengths)
    assert bench.model.commits == len(members)


@cocotb.test()
async def test_commit_and_drop(dut):
    """Passing and failing checks below and at step 16, failed streams and another length."""
    rng = random.Random(12)
    bench = Bench(dut, rng, exact=True, check_delay=(4, 20))
    await bench.start()
    jobs = Jobs()
    members = []
    length = 38
    cases = []
    for _ in range(40):
        kind = rng.choice(["ok", "miscorrect", "last_miscorrect", "last_failed", "last_ok",
                           "long", "short"])
        cases.append(kind)
    for kind in cases:
        acc = rng.randrange(NUM_ACC)
        job = jobs.take()
        step = STEP_SOFT if kind.startswith("last") else rng.randrange(STEP_SOFT)
        words = {"long": length + 1, "short": length - 1}.get(kind, length)
        crc_ok = kind in ("ok", "last_ok", "long", "short")
        stream = Stream(job, MEMBER, acc, step, kind == "last_failed", beats(rng, words))
        bench.offer(stream, crc_ok)
        members.append((job, acc))
        if rng.random() < 0.3:
            bench.offer(Stream(rng.randrange(NUM_JOBS), NONE, acc, rng.randrange(STEP_SOFT),
                               False, beats(rng, 3)), False)
    await settle_and_free(bench, jobs, members)
    for acc in range(NUM_ACC):
        bench.read_back(acc)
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
    for round_index in range(2):
        for acc in range(NUM_ACC):
            job = jobs.take()
            bench.offer(Stream(job, MEMBER, acc, rng.randrange(STEP_SOFT), False,
                               beats(rng, ACC_WORDS)), True)
            members.append((job, acc))
    await settle_and_free(bench, jobs, members)
    for acc in range(NUM_ACC):
        assert not bench.model.acc[acc].fresh
        bench.opens.append((bench.cycle, acc))
    await bench.run_until_idle()
    for acc in range(NUM_ACC):
        assert bench.model.acc[acc].fresh and bench.model.acc[acc].lost == 0
        bench.read_back(acc, ACC_WORDS)
    await bench.run_until_idle()

    checked = bench.reads_checked

    # fill again, then reset with a stream and a verdict in flight
    for acc in range(NUM_ACC):
        bench.offer(Stream(jobs.take(), MEMBER, acc, 3, False, beats(rng, ACC_WORDS)), True)
    for _ in range(ACC_WORDS * 2 + 5):
        await bench.step()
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
            step = STEP_SOFT if kind == "failed" else rng.randrange(STEP_SOFT)
            bench.offer(Stream(job, MEMBER, acc, step, kind == "failed" and rng.random() < 0.5,
                               beats(rng, 19)), kind == "added")
        await settle_and_free(bench, jobs, members, delay=(1, 3))

    # lost members of accumulator 2 past the count's limit, one free a cycle
    for index in range(300):
        bench.frees.append((bench.cycle + 1 + index, jobs.free[index % NUM_JOBS], 2))
    await bench.run_until_idle()
    assert bench.model.acc[2].lost == 255


@cocotb.test()
async def test_verdict_meets_stream(dut):
    """The next member stream of an accumulator in the cycle of its verdict, and streams of
    other accumulators and other jobs passing in that cycle."""
    rng = random.Random(15)
    bench = Bench(dut, rng, exact=True, eager=True, check_delay=(3, 6))
    await bench.start()
    jobs = Jobs()
    members = []
    for _ in range(12):
        for acc in (0, 0, 1):
            job = jobs.take()
            bench.offer(Stream(job, MEMBER, acc, rng.randrange(STEP_SOFT), False,
                               beats(rng, 4)), rng.random() < 0.8)
            members.append((job, acc))
        bench.offer(Stream(rng.randrange(NUM_JOBS), NONE, 3, 0, False, beats(rng, 2)), True)
    await settle_and_free(bench, jobs, members)
    for acc in (0, 1):
        bench.read_back(acc)
    await bench.run_until_idle()
    assert bench.settled == len(members)
