import math
import os
import random
import re
from collections import deque

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly, with_timeout

from kyl_model.block import Struct
from kyl_model.profile import Profile

HERE = os.path.dirname(os.path.abspath(__file__))
PACKAGE_FILE = os.path.join(HERE, "..", "..", "..", "rtl", "kyl_pkg.sv")
PROFILE_DIR = os.path.join(HERE, "..", "cases", "profiles")

CLOCK_PERIOD_NS = 2.5


# packed structs of kyl_pkg, read from the package itself

class PackageError(ValueError):
    pass


class Package:
    """Localparams, typedefs and packed structs of kyl_pkg, enough to lay out its structs.

    A packed array of one dimension becomes one field per element, highest index first, named
    after the array with the index appended (slots2, slots1, slots0).
    """

    def __init__(self, path=PACKAGE_FILE):
        with open(path) as source:
            text = re.sub(r"//[^\n]*", "", source.read())
        self.params = {}
        for name, expression in re.findall(
                r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*([^;]+);", text):
            self.params[name] = self.evaluate(expression)
        self.types = {"logic": 1}
        for dims, name in re.findall(r"typedef\s+logic\s*((?:\[[^\]]*\]\s*)*)(\w+)\s*;", text):
            self.types[name] = math.prod(self.dim_sizes(dims))
        for dims, name in re.findall(
                r"typedef\s+enum\s+logic\s*((?:\[[^\]]*\]\s*)*)\{[^}]*\}\s*(\w+)\s*;", text):
            self.types[name] = math.prod(self.dim_sizes(dims))
        self.bodies = dict((name, body) for body, name in re.findall(
            r"typedef\s+struct\s+packed\s*\{([^}]*)\}\s*(\w+)\s*;", text))
        self.structs = {}

    def evaluate(self, expression):
        python = expression.replace("$clog2", "clog2").replace("/", "//")
        if not re.fullmatch(r"[\w\s()+*/-]+", python):
            raise PackageError(f"cannot evaluate {expression!r}")
        names = dict(self.params, clog2=lambda value: (value - 1).bit_length())
        try:
            return int(eval(python, {"__builtins__": {}}, names))
        except NameError as exc:
            raise PackageError(f"cannot evaluate {expression!r}: {exc}") from None

    def dim_sizes(self, dims):
        sizes = []
        for high, low in re.findall(r"\[([^:\]]+):([^\]]+)\]", dims):
            sizes.append(self.evaluate(high) - self.evaluate(low) + 1)
        return sizes

    def width(self, type_name):
        if type_name in self.types:
            return self.types[type_name]
        return self.struct(type_name).width

    def struct(self, name):
        if name in self.structs:
            return self.structs[name]
        if name not in self.bodies:
            raise PackageError(f"{name} is not a packed struct of kyl_pkg")
        fields = []
        for line in self.bodies[name].split(";"):
            if not line.strip():
                continue
            match = re.fullmatch(r"\s*(\w+)\s*((?:\[[^\]]*\]\s*)*)(\w+)\s*", line)
            if not match:
                raise PackageError(f"{name}: cannot read the field {line.strip()!r}")
            type_name, dims, field = match.groups()
            sizes = self.dim_sizes(dims)
            element = self.width(type_name)
            if type_name == "logic" and sizes:
                element = sizes.pop()
            if len(sizes) == 1:
                fields += [(f"{field}{index}", element) for index in reversed(range(sizes[0]))]
            else:
                fields.append((field, element * math.prod(sizes)))
        self.structs[name] = Struct(name, fields)
        return self.structs[name]


PACKAGE = Package()
HARD_LOAD = PACKAGE.struct("kyl_hard_load_t")
SOFT_LOAD = PACKAGE.struct("kyl_soft_load_t")
SOFT_LAUNCH = PACKAGE.struct("kyl_soft_launch_t")
SOFT_RETURN = PACKAGE.struct("kyl_soft_return_t")
DEC_RESULT = PACKAGE.struct("kyl_dec_result_t")
DEC_HDR = PACKAGE.struct("kyl_dec_hdr_t")
SB_REQ = PACKAGE.struct("kyl_sb_req_t")
FILL_REQ = PACKAGE.struct("kyl_fill_req_t")
FILL_WORD = PACKAGE.struct("kyl_fill_word_t")
PROF_HDR0 = PACKAGE.struct("kyl_prof_hdr0_t")
PROF_HDR = PACKAGE.struct("kyl_prof_hdr_t")
LLR_MAP = PACKAGE.struct("kyl_llr_map_t")
BEAT_BITS = PACKAGE.params["BEAT_W"]
LLR_BITS = PACKAGE.params["LLR_W"]
PS_SOFT_BASE = PACKAGE.params["PS_SOFT_BASE"]
PS_HARD_BASE = PACKAGE.params["PS_HARD_BASE"]


# bit and word conversions

def bits_to_words(bits, count, rng=None):
    """Beats of a bit vector, bit 512 k + i in bit i of beat k; with rng, random past the end."""
    padded = np.zeros(count * BEAT_BITS, dtype=np.uint8)
    padded[:bits.size] = bits
    if rng is not None:
        tail = count * BEAT_BITS - bits.size
        padded[bits.size:] = [rng.getrandbits(1) for _ in range(tail)]
    packed = np.packbits(padded, bitorder="little").tobytes()
    return [int.from_bytes(packed[64 * k:64 * (k + 1)], "little") for k in range(count)]


def words_to_bits(words):
    data = b"".join(word.to_bytes(BEAT_BITS // 8, "little") for word in words)
    return np.unpackbits(np.frombuffer(data, dtype=np.uint8), bitorder="little")


def join_lanes(values, width):
    """One word of lanes, lane 0 lowest; each value is cut to width bits."""
    word = 0
    for lane, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (width * lane)
    return word


def split_lanes(word, count, width):
    return [(word >> (width * lane)) & ((1 << width) - 1) for lane in range(count)]


# profile store

def load_profile(name):
    return Profile.load(os.path.join(PROFILE_DIR, f"{name}.json"))


def store_words(profile, soft_list):
    """(index, word) of the header and one list of a profile, as the fill bus sends them."""
    hdr0, hdr1 = profile.header_words()
    if soft_list:
        base, words = PS_SOFT_BASE, profile.soft_words()
    else:
        base, words = PS_HARD_BASE, profile.hard_words_packed()
    return [(0, hdr0), (1, hdr1)] + [(base + i, word) for i, word in enumerate(words)]


class FillResponder:
    """Fill bus of the bench's core: answers each request with the profile image of the bank
    asked for in bench.banks, and sends words for other cores and idle noise in between."""

    def __init__(self, bench, soft_list, ready_rate=0.6, gap_rate=0.2, noise_rate=0.2):
        self.bench = bench
        self.dut = bench.dut
        self.rng = bench.rng
        self.core_id = bench.core_id
        self.soft_list = soft_list
        self.ready_rate = ready_rate
        self.gap_rate = gap_rate
        self.noise_rate = noise_rate
        self.widths = dict(FILL_WORD.fields)
        self.queue = deque()
        self.requests = []
        self.ready = 0

    def random_word(self, dest, last):
        return FILL_WORD.pack(dest=dest, index=self.rng.getrandbits(self.widths["index"]),
                              last=last, data=self.rng.getrandbits(self.widths["data"]))

    def drive(self, idle=False):
        dut = self.dut
        self.ready = int(self.rng.random() < self.ready_rate)
        dut.fill_req_ready.value = self.ready
        if idle:
            dut.fill_word_valid.value = 0
            return
        if self.queue and self.rng.random() >= self.gap_rate:
            index, data, last = self.queue.popleft()
            dut.fill_word_valid.value = 1
            dut.fill_word.value = FILL_WORD.pack(dest=self.core_id, index=index, last=last,
                                                 data=data)
        elif self.rng.random() < self.noise_rate:
            cores = 1 << self.widths["dest"]
            other = self.rng.choice([d for d in range(cores) if d != self.core_id])
            dut.fill_word_valid.value = 1
            dut.fill_word.value = self.random_word(other, self.rng.getrandbits(1))
        else:
            dut.fill_word_valid.value = 0
            dut.fill_word.value = self.random_word(self.core_id, 1)

    def watch(self):
        """After ReadOnly of the cycle that drive() set up."""
        bench = self.bench
        valid = int(self.dut.fill_req_valid.value)
        word = int(self.dut.fill_req.value) if valid else None
        if not bench.handshake("fill_req", valid, word, self.ready):
            return
        request = FILL_REQ.unpack(word)
        self.requests.append((bench.cycle, request))
        if request["soft_list"] != int(self.soft_list):
            kind = "hard" if self.soft_list else "soft"
            bench.error(f"core {self.core_id} asked for a {kind} list: {request}")
        if self.queue:
            bench.error(f"fill request {request} while {len(self.queue)} words of the "
                        f"previous fill are still to come")
        key = (request["profile"], request["bank"])
        if key not in bench.banks:
            bench.error(f"fill request for an unwritten bank {key}")
            return
        words = store_words(bench.banks[key][0], self.soft_list)
        for position, (index, data) in enumerate(words):
            self.queue.append((index, data, int(position == len(words) - 1)))


class FillLines:
    """Fill bus of a soft core with a request line per context (Kyllini-LDPC configuration path,
    section Fill bus). Raised lines are answered one at a time in random order, at times the next
    one in the cycle of the open fill's last word, and the first word of a fill comes two or more
    cycles after its answer. Words for other cores and idle noise go in between.

    The claims and commits seen by the bench give the contexts that wait for a fill. A waiting
    context must have its line up from the cycle after its claim, and a line must never be up
    without a waiting context. A raised line holds its request, with the tag of its context,
    until it is answered.
    """

    def __init__(self, bench, lines, ready_rate=0.6, gap_rate=0.2, noise_rate=0.2,
                 chain_rate=0.5):
        self.bench = bench
        self.dut = bench.dut
        self.rng = bench.rng
        self.core_id = bench.core_id
        self.lines = lines
        self.ready_rate = ready_rate
        self.gap_rate = gap_rate
        self.noise_rate = noise_rate
        self.chain_rate = chain_rate
        self.widths = dict(FILL_WORD.fields)

        # lines that the test keeps unanswered
        self.hold = set()

        # answers as (cycle, request) and (cycle, line, request), last words and rises as
        # (cycle, line)
        self.requests = []
        self.answers = []
        self.ends = []
        self.rises = []
        self.reset()

    def reset(self):
        # words of the open fill as (index, data, last, line), and the cycle of its first word
        self.queue = deque()
        self.first_at = 0
        self.ready = 0
        self.last_driven = None
        self.raised = 0

        # tag of each context as (profile, bank, gen, host), whether it can still hit, and
        # whether its cache is complete
        self.tags = [None] * self.lines
        self.tag_valid = [False] * self.lines
        self.complete = [False] * self.lines

        # claim cycle of each waiting context, and whether the claim hit in the cycle of a
        # commit of its bank, which may fill or not
        self.waits = [None] * self.lines
        self.unsure = [False] * self.lines
        self.reported = [False] * self.lines
        self.claims_now = []
        self.commits_now = []

    def random_word(self, dest, last):
        return FILL_WORD.pack(dest=dest, index=self.rng.getrandbits(self.widths["index"]),
                              last=last, data=self.rng.getrandbits(self.widths["data"]))

    def claim(self, ctx, desc):
        """A load's first beat into a free context in this cycle."""
        self.claims_now.append((ctx, desc))

    def commit(self, prof_index, bank):
        """A commit broadcast in this cycle."""
        self.commits_now.append((prof_index, bank))

    def drive(self):
        dut = self.dut
        bench = self.bench
        self.last_driven = None
        if self.queue and bench.cycle >= self.first_at and self.rng.random() >= self.gap_rate:
            index, data, last, line = self.queue.popleft()
            dut.fill_word_valid.value = 1
            dut.fill_word.value = FILL_WORD.pack(dest=self.core_id, index=index, last=last,
                                                 data=data)
            if last:
                self.last_driven = line
        elif self.rng.random() < self.noise_rate:
            cores = 1 << self.widths["dest"]
            other = self.rng.choice([d for d in range(cores) if d != self.core_id])
            dut.fill_word_valid.value = 1
            dut.fill_word.value = self.random_word(other, self.rng.getrandbits(1))
        else:
            dut.fill_word_valid.value = 0
            dut.fill_word.value = self.random_word(self.core_id, 1)

        # the lines leave flops, so those seen now are those of the coming edge
        value = dut.fill_req_valid.value
        valid = int(value) if value.is_resolvable else 0
        raised = [line for line in range(self.lines) if valid >> line & 1]
        ready = 0
        for line in range(self.lines):
            if line not in raised and self.rng.random() < self.noise_rate:
                ready |= 1 << line
        candidates = [line for line in raised if line not in self.hold]
        rate = self.chain_rate if self.last_driven is not None else self.ready_rate
        if candidates and not self.queue and self.rng.random() < rate:
            ready |= 1 << self.rng.choice(candidates)
        self.ready = ready
        dut.fill_req_ready.value = ready

    def watch(self):
        """After ReadOnly of the cycle that drive() set up."""
        bench = self.bench
        cycle = bench.cycle
        valid = int(self.dut.fill_req_valid.value)
        words = split_lanes(int(self.dut.fill_req.value), self.lines, FILL_REQ.width)
        answered = []
        for line in range(self.lines):
            up = valid >> line & 1
            ready = self.ready >> line & 1
            if up and not self.raised >> line & 1:
                self.rises.append((cycle, line))
            self.check_line(line, up, FILL_REQ.unpack(words[line]))
            if bench.handshake(f"fill_req line {line}", up, words[line] if up else None, ready):
                answered.append(line)
        self.raised = valid
        if len(answered) > 1:
            bench.error(f"test bench answered lines {answered} at once")

        # the context of the last word has a complete cache from the next cycle on
        if self.last_driven is not None:
            self.ends.append((cycle, self.last_driven))
            self.complete[self.last_driven] = True
        for line in answered:
            self.answer(line, FILL_REQ.unpack(words[line]))
        self.take_claims()

    def check_line(self, line, up, request):
        bench = self.bench
        since = self.waits[line]
        if since is None:
            if up:
                bench.error(f"fill line {line} raised while context {line} waits for no fill")
            return
        if not up:
            if bench.cycle > since:
                if self.unsure[line]:
                    # the claim met a commit of its bank and counted as a hit
                    self.waits[line] = None
                    self.unsure[line] = False
                elif not self.reported[line]:
                    bench.error(f"context {line} waits for a fill since its claim in cycle "
                                f"{since}, and its line is still down")
                    self.reported[line] = True
            return
        self.unsure[line] = False
        profile, bank, _, host = self.tags[line]
        want = dict(profile=profile, bank=bank, soft_list=1, host=host)
        if request != want:
            bench.error(f"fill line {line}: request {request}, context {line} claimed {want}")

    def answer(self, line, request):
        bench = self.bench
        self.requests.append((bench.cycle, request))
        self.answers.append((bench.cycle, line, request))
        self.waits[line] = None
        self.unsure[line] = False
        if self.queue:
            bench.error(f"test bench answered line {line} with {len(self.queue)} words of the "
                        f"open fill to come")
        key = (request["profile"], request["bank"])
        if key not in bench.banks:
            bench.error(f"fill request for an unwritten bank {key}")
            return
        words = store_words(bench.banks[key][0], True)
        for position, (index, data) in enumerate(words):
            self.queue.append((index, data, int(position == len(words) - 1), line))
        self.first_at = bench.cycle + 2

    def take_claims(self):
        cycle = self.bench.cycle
        committed = set(self.commits_now)
        for ctx, desc in self.claims_now:
            tag = (desc["profile"], desc["bank"], desc["gen"], desc["host"])
            dropped = (desc["profile"], desc["bank"]) in committed
            hit = self.tag_valid[ctx] and self.complete[ctx] and self.tags[ctx][:3] == tag[:3]
            if not hit or dropped:
                self.waits[ctx] = cycle
                self.unsure[ctx] = hit
                self.reported[ctx] = False
                self.tags[ctx] = tag
                self.complete[ctx] = False
            self.tag_valid[ctx] = not dropped
        claimed = {ctx for ctx, _ in self.claims_now}
        for ctx in range(self.lines):
            if ctx in claimed or self.tags[ctx] is None:
                continue
            if self.tags[ctx][:2] in committed:
                self.tag_valid[ctx] = False
        self.claims_now = []
        self.commits_now = []


# bench setup

class UnitBench:
    """Clock, reset, error log and cycle watchdogs of a unit testbench."""

    def __init__(self, dut, test_name):
        self.dut = dut
        self.rng = random.Random(f"{cocotb.RANDOM_SEED}:{test_name}")
        self.cycle = 0
        self.errors = []
        self.in_reset = False
        self.held = {}

    def error(self, text):
        message = f"cycle {self.cycle}: {text}"
        self.dut._log.error(message)
        self.errors.append(message)

    def info(self, text):
        self.dut._log.info(text)

    def check_widths(self, ports):
        """Each port against the struct it carries, or (struct, count) for an array of them, so a
        stale field list fails at once."""
        for port, struct in ports.items():
            struct, count = struct if isinstance(struct, tuple) else (struct, 1)
            width = len(getattr(self.dut, port))
            if width != count * struct.width:
                self.error(f"{port} is {width} bits, {count} x {struct.name} packs "
                           f"{count * struct.width}")

    def handshake(self, name, valid, value, ready):
        """True on a transfer; a valid that waits must stay, with its data, into the next cycle."""
        held = self.held.pop(name, None)
        if held is not None:
            if not valid:
                self.error(f"{name}: valid dropped before ready")
            elif value != held:
                self.error(f"{name}: data changed while valid waited")
        if valid and not ready:
            self.held[name] = value
        return bool(valid and ready)

    def drive_zero(self, names):
        for name in names:
            getattr(self.dut, name).value = 0

    def start_clock(self):
        # rst_n and clk are written at once, ahead of the first evaluation of the start state, where
        # a queued write would land too late to keep a clock edge there from meeting rst_n high
        self.dut.rst_n.set(Immediate(0))
        self.dut.clk.set(Immediate(0))
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_PERIOD_NS, unit="ns").start(start_high=False))

    async def hold_reset(self, cycles, outputs=()):
        """rst_n low from now for cycles falling edges, the named outputs checked low in each."""
        dut = self.dut
        dut.rst_n.value = 0
        for _ in range(cycles):
            if outputs:
                await ReadOnly()
                for name in outputs:
                    if int(getattr(dut, name).value):
                        self.error(f"{name} high in reset")
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def wait_event(self, event, limit_cycles):
        await with_timeout(event.wait(), limit_cycles * CLOCK_PERIOD_NS, "ns")

    def report(self):
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"
