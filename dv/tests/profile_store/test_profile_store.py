from collections import deque

import cocotb

from store_env import (HARD_BASE, HARD_CORES, HARD_LIST_MAX, PROFILES, SOFT_BASE, SOFT_LIST_MAX,
                       TABLE_LLR, TABLE_RETRY, TABLE_WORDS, WORD_BITS, StopTest, StoreBench,
                       list_words)

# cycles a bench waits for the store to finish its work before it gives up
DRAIN_LIMIT = 6_000

# both list regions whole, and a few words past the longest soft list
SOFT_REGION = range(SOFT_BASE, SOFT_BASE + SOFT_LIST_MAX + 8)
HARD_REGION = range(HARD_BASE, HARD_BASE + HARD_LIST_MAX)


async def bench_for(dut, name):
    bench = StoreBench(dut, name)
    await bench.start()
    return bench


async def run(bench, body):
    try:
        await body()
    except StopTest as stop:
        bench.error(f"test stopped: {stop}")
    finally:
        for name, count in sorted(bench.cover.items()):
            bench.info(f"{name}: {count}")
    bench.report()


async def drain(bench, limit=DRAIN_LIMIT):
    for _ in range(limit):
        if bench.idle():
            return
        await bench.step()
    bench.error(f"store still busy after {limit} cycles")


async def wait_for(bench, condition, limit, what):
    for _ in range(limit):
        if condition():
            return
        await bench.step()
    bench.error(f"{what} did not happen within {limit} cycles")
    raise StopTest(what)


def require(bench, minimums):
    for name, count in minimums.items():
        if bench.cover[name] < count:
            bench.error(f"{name}: met {bench.cover[name]} times, the test needs {count}")


class Traffic:
    """Random fill requests on every line and table words into the banks that no fill names.

    Each profile has one bank that requests may name. The other bank is written whole with a
    new header and lists, and once it has settled the profile takes no new requests until its
    fills have ended, then swaps banks.
    """

    def __init__(self, bench, any_fields=False, big_rate=0.06):
        self.bench = bench
        self.rng = bench.rng
        self.any_fields = any_fields
        self.big_rate = big_rate
        self.readable = [0] * PROFILES
        self.draining = [False] * PROFILES
        self.jobs = deque()
        self.writing = None
        self.load = 0.1
        self.swaps = 0

    def header(self):
        """Counts that a commit accepts, with the longest lists at big_rate."""
        rng = self.rng
        if rng.random() < self.big_rate:
            soft = rng.choice([4 * SOFT_LIST_MAX - 3, 4 * SOFT_LIST_MAX,
                               rng.randint(400, 4 * SOFT_LIST_MAX)])
        else:
            soft = rng.randint(1, 60)
        if rng.random() < self.big_rate:
            hard = rng.choice([HARD_LIST_MAX - 1, HARD_LIST_MAX, rng.randint(200, HARD_LIST_MAX)])
        else:
            hard = rng.randint(1, 30)
        return self.bench.random_header(soft, hard)

    async def setup(self):
        bench = self.bench
        for profile in range(PROFILES):
            bench.queue_image(profile, 0, bench.random_header(self.rng.randint(1, 40),
                                                              self.rng.randint(1, 20)))
        self.jobs.extend(range(PROFILES))
        await drain(bench)
        await wait_for(bench, lambda: all(bench.settled((p, 0)) for p in range(PROFILES)), 20,
                       "settling")

    def other_words(self):
        for _ in range(self.rng.randint(1, 3)):
            table = self.rng.choice([TABLE_LLR, TABLE_RETRY])
            self.bench.queue_write(table, self.rng.getrandbits(1),
                                   self.rng.randrange(TABLE_WORDS[table]),
                                   self.rng.getrandbits(WORD_BITS))

    def tables(self):
        bench = self.bench
        if self.writing is None and self.jobs and not bench.writes:
            profile = self.jobs.popleft()
            bank = 1 - self.readable[profile]
            bench.queue_image(profile, bank, self.header(), noise=self.rng.randint(0, 8))
            self.writing = (profile, bank)
        elif self.writing is not None and bench.settled(self.writing):
            self.draining[self.writing[0]] = True
            self.writing = None
        if not bench.writes and self.rng.random() < 0.01:
            self.other_words()
        for profile in range(PROFILES):
            key = (profile, self.readable[profile])
            if self.draining[profile] and not bench.lines_on(key) and \
                    key not in bench.model.banks_in_use():
                self.readable[profile] ^= 1
                self.draining[profile] = False
                self.jobs.append(profile)
                self.swaps += 1

    def requests(self):
        bench = self.bench
        rng = self.rng
        if bench.cycle % 400 == 0:
            self.load = rng.choice([0.005, 0.03, 0.1, 0.3])
        open_profiles = [p for p in range(PROFILES) if not self.draining[p]]
        if not open_profiles:
            return
        pairs = {k for pair in bench.soft_pairs for k in pair}
        for pair in bench.soft_pairs:
            if all(bench.line_idle(k) and self.free(k) for k in pair) and \
                    rng.random() < self.load / 2:
                for k in pair:
                    self.raise_random(k, open_profiles)
        for line in bench.line:
            if line.index in pairs and rng.random() < 0.5:
                continue
            if bench.line_idle(line.index) and self.free(line.index) and \
                    rng.random() < self.load:
                self.raise_random(line.index, open_profiles)

    def free(self, index):
        """A hard line asks again only once its fill has ended, a soft line also while its fill
        streams."""
        line = self.bench.line[index]
        if line.soft and self.rng.random() < 0.5:
            return True
        return line.fill is None or line.fill.last_word is not None

    def raise_random(self, index, profiles):
        bench = self.bench
        line = bench.line[index]
        profile = self.rng.choice(profiles)
        if self.any_fields:
            soft_list, host = self.rng.getrandbits(1), self.rng.getrandbits(1)
        else:
            soft_list, host = line.soft, line.soft and self.rng.random() < 0.5
        bench.raise_line(index, profile, self.readable[profile], soft_list, host)
        line.free_at = bench.cycle + self.rng.choice([1, 1, 2, 5, 20])

    async def run(self, cycles):
        bench = self.bench
        await self.setup()
        bench.write_rate = 0.7
        end = bench.cycle + cycles
        while bench.cycle < end:
            self.tables()
            self.requests()
            await bench.step()
        for _ in range(DRAIN_LIMIT):
            if all(line.request is None for line in bench.line) and not bench.model.busy():
                break
            await bench.step()
        else:
            bench.error("requests still raised after the traffic")
        bench.info(f"{len(bench.fills)} fills, {self.swaps} bank swaps in {bench.cycle} cycles")


@cocotb.test()
async def test_fill_traffic(dut):
    """Random requests of the cores' kinds on every line, both lines of a soft core often
    raised at once, table words into the unused banks and bank swaps."""
    bench = await bench_for(dut, "fill_traffic")

    async def body():
        traffic = Traffic(bench)
        await traffic.run(50_000)
        minimums = {
            "host line ahead of others": 20,
            "host lines in rotation": 5,
            "rotation among raised lines": 200,
            "grant in the cycle after the last read": 200,
            "profile word during a fill": 50,
            "other table word during a fill": 5,
            "answer in the cycle of the core's last word": 5,
        }
        if bench.soft_pairs:
            minimums["both lines of a soft core raised at once"] = 20
        require(bench, minimums)
        clamped = [f for f in bench.fills if f.indices is not None and
                   len(f.indices) - 2 == (SOFT_LIST_MAX if f.request["soft_list"]
                                          else HARD_LIST_MAX)]
        if not any(f.request["soft_list"] for f in clamped) or \
                not any(not f.request["soft_list"] for f in clamped):
            bench.error("no fill of the longest soft list and of the longest hard list")

    await run(bench, body)


@cocotb.test()
async def test_fill_request_fields(dut):
    """soft_list and host drawn at random on every line, hard lines included: the request's
    fields alone choose the list and the host class."""
    bench = await bench_for(dut, "fill_request_fields")

    async def body():
        traffic = Traffic(bench, any_fields=True, big_rate=0.02)
        await traffic.run(20_000)
        require(bench, {"host line ahead of others": 20, "host lines in rotation": 5})

    await run(bench, body)


@cocotb.test()
async def test_host_fill_after_hard_fill(dut):
    """Lines 6 (background) and 7 (host) raised together with hard lines 1 to 5 while line 0's
    hard fill streams: line 7 is answered when that fill ends, then the others in rotation."""
    bench = await bench_for(dut, "host_fill_after_hard_fill")

    async def body():
        bench.queue_image(0, 0, bench.random_header(soft_count=37, hard_words=40))
        bench.queue_image(1, 1, bench.random_header(soft_count=9, hard_words=5))
        await drain(bench)
        await wait_for(bench, lambda: bench.settled((0, 0)) and bench.settled((1, 1)), 20,
                       "settling")

        bench.raise_line(0, 0, 0)
        await wait_for(bench, lambda: bench.line[0].fill is not None and
                       bench.line[0].fill.first_word is not None, 50, "line 0's first word")
        first = bench.line[0].fill
        for _ in range(5):
            await bench.step()
        for k in range(1, HARD_CORES):
            bench.raise_line(k, k % 2, k % 2)
        bench.raise_line(6, 1, 1, host=False)
        bench.raise_line(7, 0, 0, host=True)
        await drain(bench)

        order = [(f.line, f.answered) for f in bench.fills]
        bench.info(f"answers (line, cycle): {order}")
        lines = [line for line, _ in order]
        if lines != [0, 7, 1, 2, 3, 4, 5, 6]:
            bench.error(f"answers in the order {lines}, expected [0, 7, 1, 2, 3, 4, 5, 6]")
        if first.last_word is None or len(order) < 2 or order[1][1] != first.last_word:
            bench.error(f"line 7 answered in cycle {order[1][1] if len(order) > 1 else None}, "
                        f"line 0's last word in cycle {first.last_word}")
        if bench.line[7].fill is not None and bench.line[7].fill.indices is not None and \
                len(bench.line[7].fill.indices) != 2 + list_words(
                    bench.model.header((0, 0)), True):
            bench.error("line 7's fill is not the soft list of profile 0 bank 0")

    await run(bench, body)


@cocotb.test()
async def test_table_words_during_fill(dut):
    """Table words at their highest rate during a hard and a host soft fill: each profile word
    holds the fill for its cycle, LLR and retry words do not."""
    bench = await bench_for(dut, "table_words_during_fill")

    async def body():
        bench.queue_image(2, 0, bench.random_header(soft_count=300, hard_words=120))
        await drain(bench)
        await wait_for(bench, lambda: bench.settled((2, 0)), 20, "settling")

        for k, table in enumerate([2, TABLE_LLR, 3, TABLE_RETRY] * 60 + [2] * 40):
            bank = 1 if table < PROFILES else k % 2
            size = 1024 if table < PROFILES else TABLE_WORDS[table]
            bench.queue_write(table, bank, bench.rng.randrange(size),
                              bench.rng.getrandbits(WORD_BITS))
        bench.write_rate = 1.0
        bench.raise_line(3, 2, 0)
        bench.raise_line(bench.lines - 1, 2, 0, host=True)
        await drain(bench)

        for fill in bench.fills:
            span = fill.last_word - fill.first_word + 1
            bench.info(f"{fill}: {len(fill.indices)} words in {span} cycles, "
                       f"{fill.profile_stalls} profile words")
            if span != len(fill.indices) + fill.profile_stalls:
                bench.error(f"{fill} took {span} cycles for {len(fill.indices)} words and "
                            f"{fill.profile_stalls} profile table words")
            if 2 * span > 3 * len(fill.indices) + 2:
                bench.error(f"{fill} ran slower than two thirds of a word per cycle")
        require(bench, {"profile word during a fill": 40, "other table word during a fill": 40})

    await run(bench, body)


async def list_lengths(bench, cases):
    """Each header of cases filled alone on a hard and a soft line, from a bank whose list
    regions are written whole, so that only the header decides the length."""
    profile, bank = 3, 1
    for index in [1] + list(SOFT_REGION) + list(HARD_REGION):
        bench.queue_write(profile, bank, index, bench.rng.getrandbits(WORD_BITS))
    soft_line = bench.lines - 2
    for soft, hard in cases:
        bench.queue_write(profile, bank, 0, bench.random_header(soft, hard))
        await drain(bench)
        await wait_for(bench, lambda: bench.settled((profile, bank)), 20, "settling")
        start = len(bench.fills)
        bench.raise_line(1, profile, bank)
        bench.raise_line(soft_line, profile, bank, host=bool(soft % 2))
        await drain(bench)
        for fill in bench.fills[start:]:
            bench.info(f"soft_count {soft}, hard_words {hard}: {fill} sent "
                       f"{len(fill.indices)} words")
        if len(bench.fills) - start != 2:
            bench.error(f"soft_count {soft}, hard_words {hard}: "
                        f"{len(bench.fills) - start} fills answered, expected 2")


@cocotb.test()
async def test_list_lengths(dut):
    """The shortest and longest lists of headers that a commit accepts."""
    bench = await bench_for(dut, "list_lengths")
    cases = [(1, 1), (4, 2), (5, HARD_LIST_MAX - 1), (4 * SOFT_LIST_MAX - 3, HARD_LIST_MAX),
             (4 * SOFT_LIST_MAX, 3)]
    await run(bench, lambda: list_lengths(bench, cases))


@cocotb.test()
async def test_list_lengths_out_of_range(dut):
    """Counts that a commit refuses, held in a bank's header copy: an empty list, and lists
    longer than their region cut to 256 soft or 512 hard words."""
    bench = await bench_for(dut, "list_lengths_out_of_range")
    cases = [(0, 0), (4 * SOFT_LIST_MAX + 1, HARD_LIST_MAX + 1), (4 * SOFT_LIST_MAX + 4, 1023),
             (4 * SOFT_LIST_MAX + 5, 1),
             (2044, 1), (2045, 1), (2047, 1)]
    await run(bench, lambda: list_lengths(bench, cases))
