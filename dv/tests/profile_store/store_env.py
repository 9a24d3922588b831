from collections import Counter, deque

from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from kyl_bench import FILL_REQ, FILL_WORD, PACKAGE, PROF_HDR0, UnitBench

TBL_WRITE = PACKAGE.struct("kyl_tbl_write_t")
HARD_CORES = PACKAGE.params["NUM_HARD"]
SOFT_CORES = PACKAGE.params["NUM_SOFT"]
CORES = PACKAGE.params["NUM_CORES"]
CONTEXTS = PACKAGE.params["NUM_CTX"]
PROFILES = PACKAGE.params["NUM_PROFILES"]
BANKS = PACKAGE.params["NUM_BANKS"]
WORD_BITS = PACKAGE.params["PS_WORD_W"]

# profile table layout and fill lengths of the configuration path
SOFT_BASE = 64
HARD_BASE = 512
SOFT_LIST_MAX = 256
HARD_LIST_MAX = 512
TABLE_LLR = 4
TABLE_RETRY = 5
TABLE_WORDS = {TABLE_LLR: 8, TABLE_RETRY: 16}

# table words reach the store at most once in this many cycles
WRITE_SPACING = 3
# cycles from a bank's last table word until a fill may name it
SETTLE_CYCLES = 8
# errors after which a test stops, because the model no longer follows the design
ERROR_LIMIT = 12

OUTPUTS = ["fill_req_ready", "fill_word_valid"]


class StopTest(Exception):
    pass


def line_cores(lines):
    """Core of every request line: one line per core, or one per hard core and soft context."""
    if lines == CORES:
        return list(range(CORES))
    if lines == HARD_CORES + SOFT_CORES * CONTEXTS:
        return list(range(HARD_CORES)) + [HARD_CORES + k // CONTEXTS
                                          for k in range(SOFT_CORES * CONTEXTS)]
    raise ValueError(f"{lines} fill request lines fit neither layout")


def list_words(hdr0, soft_list):
    fields = PROF_HDR0.unpack(hdr0)
    if soft_list:
        return min(-(-fields["soft_count"] // 4), SOFT_LIST_MAX)
    return min(fields["hard_words"], HARD_LIST_MAX)


def fill_indices(hdr0, soft_list):
    base = SOFT_BASE if soft_list else HARD_BASE
    return [0, 1] + [base + k for k in range(list_words(hdr0, soft_list))]


def is_profile_word(write):
    return write is not None and write["table_id"] < PROFILES


class Fill:
    def __init__(self, granted, line=None, request=None, candidates=None):
        self.granted = granted
        self.line = line
        self.request = request
        self.candidates = candidates
        self.indices = None
        self.position = 0
        self.first_read = granted + 1
        self.last_read = None
        self.answered = None
        self.first_word = None
        self.last_word = None
        self.profile_stalls = 0

    @property
    def key(self):
        return (self.request["profile"], self.request["bank"])

    def __repr__(self):
        if self.line is None:
            return f"fill granted in cycle {self.granted} (line not yet known)"
        kind = "soft" if self.request["soft_list"] else "hard"
        host = ", host" if self.request["host"] else ""
        return (f"fill of line {self.line} ({kind}{host}, profile {self.request['profile']} "
                f"bank {self.request['bank']}) granted in cycle {self.granted}")


class StoreModel:
    """The fill bus as the configuration path specifies it, one step per cycle.

    The request flops of a cycle hold the lines of the cycle before. An idle store grants a raised
    line with soft_list and host set ahead of the others, each class in rotation from the line
    after the last one granted, and answers in the next cycle. Reads run from the answer cycle,
    one a cycle, and a profile table word takes the RAM in its own cycle. A word leaves two
    cycles after its read, and the store is idle again in the cycle after the last read.
    """

    def __init__(self, lines):
        self.lines = lines
        self.cores = line_cores(lines)
        self.ram = {}
        self.flops = [None] * lines
        # the rotation's start after reset is not specified, so the first grant sets it
        self.pointer = None
        self.active = None
        self.previous = None
        self.ready_due = {}
        self.words_due = {}
        self.cover = Counter()

    def write(self, write):
        if write["table_id"] < PROFILES:
            self.ram[(write["table_id"], write["bank"], write["index"])] = write["data"]

    def header(self, key):
        return self.ram.get(key + (0,))

    def rotation(self, pool):
        for step in range(1, self.lines + 1):
            line = (self.pointer + step) % self.lines
            if line in pool:
                return line
        raise AssertionError("empty pool")

    def start(self, fill, line, request):
        fill.line = line
        fill.request = request
        hdr0 = self.header(fill.key)
        if hdr0 is None:
            raise StopTest(f"{fill} names a bank whose header the bench never wrote")
        fill.indices = fill_indices(hdr0, request["soft_list"])
        self.pointer = line

    def resolve(self, line):
        fill = self.active if self.active is not None else self.previous
        self.start(fill, line, fill.candidates[line])

    def step(self, cycle, requests, write):
        if self.active is None:
            raised = [line for line in range(self.lines) if self.flops[line] is not None]
            if raised:
                self.grant(cycle, raised)
        fill = self.active
        if fill is not None and cycle >= fill.first_read:
            if is_profile_word(write):
                fill.profile_stalls += 1
                self.cover["profile word during a fill"] += 1
            else:
                if write is not None:
                    self.cover["other table word during a fill"] += 1
                self.read(cycle, fill)
        if write is not None:
            self.write(write)
        self.flops = list(requests)

    def grant(self, cycle, raised):
        host = [line for line in raised
                if self.flops[line]["soft_list"] and self.flops[line]["host"]]
        pool = host or raised
        if host and len(host) < len(raised):
            self.cover["host line ahead of others"] += 1
        if len(host) > 1:
            self.cover["host lines in rotation"] += 1
        if len(pool) > 1:
            self.cover["rotation among raised lines"] += 1
        if self.previous is not None and self.previous.last_read == cycle - 1:
            self.cover["grant in the cycle after the last read"] += 1
        if self.pointer is None:
            fill = Fill(cycle, candidates={line: self.flops[line] for line in pool})
            self.ready_due[cycle + 1] = set(pool)
        else:
            line = self.rotation(pool)
            fill = Fill(cycle)
            self.start(fill, line, self.flops[line])
            self.ready_due[cycle + 1] = line
        self.active = fill

    def read(self, cycle, fill):
        index = fill.indices[fill.position]
        address = fill.key + (index,)
        if address not in self.ram:
            raise StopTest(f"{fill} reads index {index}, which the bench never wrote")
        last = fill.position == len(fill.indices) - 1
        self.words_due[cycle + 2] = (fill, dict(dest=self.cores[fill.line], index=index,
                                                last=int(last), data=self.ram[address]))
        fill.position += 1
        if last:
            fill.last_read = cycle
            self.previous = fill
            self.active = None

    def busy(self):
        return self.active is not None or bool(self.ready_due) or bool(self.words_due)

    def banks_in_use(self):
        fill = self.active
        if fill is None:
            return set()
        if fill.line is None:
            return {(r["profile"], r["bank"]) for r in fill.candidates.values()}
        return {fill.key}


class Line:
    def __init__(self, index, core, soft):
        self.index = index
        self.core = core
        self.soft = soft
        self.request = None
        self.raised = None
        self.fill = None
        self.free_at = 0


class StoreBench(UnitBench):
    """Requesters of every fill line and the table word stream of kyl_profile_store, checked
    cycle by cycle against StoreModel."""

    def __init__(self, dut, test_name):
        super().__init__(dut, test_name)
        self.lines = len(dut.fill_req_valid)
        self.cores = line_cores(self.lines)
        self.copies = len(dut.fill_word) // FILL_WORD.width
        self.model = StoreModel(self.lines)
        self.line = [Line(k, self.cores[k], k >= HARD_CORES) for k in range(self.lines)]
        self.writes = deque()
        self.last_write = -WRITE_SPACING
        self.write_rate = 1.0
        self.written_at = {}
        self.fills = []
        self.last_answer = {}
        self.cover = self.model.cover

    @property
    def soft_pairs(self):
        """Lines of each soft core that has more than one."""
        pairs = {}
        for line in self.line[HARD_CORES:]:
            pairs.setdefault(line.core, []).append(line.index)
        return [lines for lines in pairs.values() if len(lines) > 1]

    def error(self, text):
        super().error(text)
        if len(self.errors) >= ERROR_LIMIT:
            raise StopTest(f"{len(self.errors)} errors")

    # setup

    async def start(self):
        dut = self.dut
        if self.copies != CORES or len(dut.fill_word) != CORES * FILL_WORD.width:
            self.error(f"fill_word is {len(dut.fill_word)} bits, not {CORES} copies of "
                       f"kyl_fill_word_t")
        if len(dut.fill_req) != self.lines * FILL_REQ.width:
            self.error(f"fill_req is {len(dut.fill_req)} bits for {self.lines} lines")
        if len(dut.store) != TBL_WRITE.width:
            self.error(f"store is {len(dut.store)} bits, kyl_tbl_write_t packs {TBL_WRITE.width}")
        self.info(f"{self.lines} fill request lines, cores {self.cores}")
        for name in ("fill_req_valid", "fill_req", "store_valid", "store", "retry_bank",
                     "retry_list", "retry_index"):
            getattr(dut, name).value = 0
        self.start_clock()
        # the start state is random and rst_n may never fall, so the first clock edge resets
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        await self.hold_reset(4, OUTPUTS)

    # stimulus

    def raise_line(self, index, profile, bank, soft_list=None, host=False):
        line = self.line[index]
        assert line.request is None, f"line {index} is already raised"
        if soft_list is None:
            soft_list = line.soft
        line.request = dict(profile=profile, bank=bank, soft_list=int(soft_list), host=int(host))
        line.raised = self.cycle + 1

    def line_idle(self, index):
        line = self.line[index]
        return line.request is None and self.cycle + 1 >= line.free_at

    def queue_write(self, table, bank, index, data):
        self.writes.append(dict(table_id=table, bank=bank, index=index, data=data))

    def queue_image(self, profile, bank, hdr0, noise=0):
        """Header words, both lists as far as the header reads, and noise in unread words."""
        words = [(0, hdr0), (1, self.rng.getrandbits(WORD_BITS))]
        for base, count in ((SOFT_BASE, list_words(hdr0, True)),
                            (HARD_BASE, list_words(hdr0, False))):
            words += [(base + k, self.rng.getrandbits(WORD_BITS)) for k in range(count)]
        read = {index for index, _ in words}
        unread = [index for index in range(2, 1024) if index not in read]
        words += [(index, self.rng.getrandbits(WORD_BITS))
                  for index in self.rng.sample(unread, min(noise, len(unread)))]
        self.rng.shuffle(words)
        for index, data in words:
            self.queue_write(profile, bank, index, data)

    def random_header(self, soft_count, hard_words):
        fields = {name: self.rng.getrandbits(width) for name, width in PROF_HDR0.fields}
        fields.update(soft_count=soft_count, hard_words=hard_words)
        return PROF_HDR0.pack(fields)

    def settled(self, key):
        return self.cycle >= self.written_at.get(key, -SETTLE_CYCLES) + SETTLE_CYCLES and \
            not any((w["table_id"], w["bank"]) == key for w in self.writes)

    def lines_on(self, key):
        return [line.index for line in self.line if line.request is not None and
                (line.request["profile"], line.request["bank"]) == key]

    def idle(self):
        return not self.writes and not self.model.busy() and \
            all(line.request is None for line in self.line)

    # one cycle

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        cycle = self.cycle
        dut = self.dut

        write = None
        if self.writes and cycle - self.last_write >= WRITE_SPACING and \
                self.rng.random() < self.write_rate:
            write = self.writes.popleft()
            self.last_write = cycle
            if write["table_id"] < PROFILES:
                key = (write["table_id"], write["bank"])
                if key in self.banks_read():
                    raise StopTest(f"bench writes bank {key} while a fill may read it")
                self.written_at[key] = cycle
        dut.store_valid.value = int(write is not None)
        dut.store.value = TBL_WRITE.pack(write) if write is not None else 0

        valid = 0
        packed = 0
        requests = [None] * self.lines
        for line in self.line:
            if line.request is not None:
                valid |= 1 << line.index
                packed |= FILL_REQ.pack(line.request) << (FILL_REQ.width * line.index)
                requests[line.index] = line.request
        dut.fill_req_valid.value = valid
        dut.fill_req.value = packed
        for pair in self.soft_pairs:
            if all(self.line[k].raised == cycle for k in pair):
                self.cover["both lines of a soft core raised at once"] += 1

        await ReadOnly()
        self.check_words(cycle)
        self.check_answers(cycle)
        self.model.step(cycle, requests, write)

    def banks_read(self):
        return self.model.banks_in_use() | {
            (line.request["profile"], line.request["bank"])
            for line in self.line if line.request is not None}

    def sample(self, name):
        value = getattr(self.dut, name).value
        if not value.is_resolvable:
            self.error(f"{name} is {value}")
            return 0
        return int(value)

    def check_answers(self, cycle):
        ready = self.sample("fill_req_ready")
        seen = [k for k in range(self.lines) if ready >> k & 1]
        expected = self.model.ready_due.pop(cycle, None)

        # protocol of every answer, from the requesters' side
        if len(seen) > 1:
            self.error(f"answers on lines {seen} in one cycle")
        for k in seen:
            line = self.line[k]
            if line.request is None:
                self.error(f"answer on line {k}, which is not raised")
            elif cycle < line.raised + 2:
                self.error(f"answer on line {k} in cycle {cycle}, its request rose in "
                           f"cycle {line.raised}")
            if self.fills and (self.fills[-1].last_word is None or
                               self.fills[-1].last_word > cycle):
                self.error(f"answer on line {k} before the last word of {self.fills[-1]}")

        if isinstance(expected, set):
            if len(seen) == 1 and seen[0] in expected:
                self.model.resolve(seen[0])
                self.info(f"first grant after reset on line {seen[0]} of {sorted(expected)}")
            else:
                self.error(f"answer expected on one of lines {sorted(expected)}, seen on {seen}")
                raise StopTest("first grant missed")
        elif expected is None:
            if seen:
                self.error(f"answer on line {seen} where the model grants none")
        elif seen != [expected]:
            self.error(f"answer expected on line {expected}, seen on {seen or 'none'}")

        matched = isinstance(expected, set) or seen == [expected]
        for k in seen:
            line = self.line[k]
            if line.request is None:
                continue
            fill = self.model.active if matched else None
            if fill is not None:
                fill.answered = cycle
                self.fills.append(fill)
                previous = self.last_answer.get(line.core)
                if previous is not None and previous.last_word == cycle:
                    self.cover["answer in the cycle of the core's last word"] += 1
                self.last_answer[line.core] = fill
            line.fill = fill
            line.request = None
            line.raised = None

    def check_words(self, cycle):
        valid = self.sample("fill_word_valid")
        expected = self.model.words_due.pop(cycle, None)
        if expected is None:
            if valid:
                self.error("fill_word_valid where the model sends no word")
            return
        fill, word = expected
        if not valid:
            self.error(f"no fill word where the model sends index {word['index']} of {fill}")
            return
        copies = self.sample("fill_word")
        mask = (1 << FILL_WORD.width) - 1
        values = [copies >> (FILL_WORD.width * k) & mask for k in range(self.copies)]
        if len(set(values)) > 1:
            self.error(f"fill_word copies differ: {[FILL_WORD.unpack(v) for v in values]}")
        seen = FILL_WORD.unpack(values[0])
        if seen != word:
            diff = {name: (word[name], seen[name]) for name in word if word[name] != seen[name]}
            self.error(f"{fill}, index {word['index']}: expected and seen {diff}")

        # rules of the fill stream, from the answers seen
        if fill.first_word is None:
            fill.first_word = cycle
            if fill.answered is None or cycle < fill.answered + 2:
                self.error(f"first word of {fill} in cycle {cycle}, answered in "
                           f"{fill.answered}")
        # answers of this cycle are not yet in last_answer
        if self.last_answer.get(word["dest"]) is not fill:
            self.error(f"word for core {word['dest']} in cycle {cycle} is not of the fill "
                       f"answered last on its lines")
        if word["last"]:
            fill.last_word = cycle
