"""Transaction-level model of kyl_top."""

from dataclasses import dataclass, field

import numpy as np

from . import parity as par
from .profile import (HDR0_WIDTHS, HDR1_WIDTHS, SOFT_ENTRY_WIDTHS, Profile, decode_hard_word,
                      unpack_fields)
from .track import NUM_GROUPS, TrackConfig, TrackModel, to_bits, to_signed

NUM_JOBS = 128
NUM_HARD = 6
NUM_SOFT = 2
NUM_SLOTS = 64
NUM_PROFILES = 4
NUM_TABLES = 7
MAX_REREADS = 15
STEP_SOFT = 16
MAX_ITER = 30
BEAT_BYTES = 64
RING_RECORD_BYTES = 64
RING_IN_FLIGHT = 4

CLASS_HOST = 0

STATUS_OK = 0
STATUS_UNCORRECTABLE = 1
STATUS_REJECTED = 2
STATUS_READ_ERROR = 3
STATUS_DMA_ERROR = 4
STATUS_ABORTED = 5
STATUS_NAMES = {0: "ok", 1: "uncorrectable", 2: "rejected", 3: "read error", 4: "DMA error",
                5: "aborted"}

DECODER_NONE = 0
DECODER_HARD = 1
DECODER_SOFT = 2

TABLE_LLR = 4
TABLE_RETRY = 5
TABLE_SCHED = 6
TABLE_WORDS = {0: 1024, 1: 1024, 2: 1024, 3: 1024, TABLE_LLR: 8, TABLE_RETRY: 16, TABLE_SCHED: 2}

AXI_OKAY = 0
AXI_SLVERR = 2
AXI_DECERR = 3


class Struct:
    """A packed struct of kyl_pkg, first field most significant."""

    def __init__(self, name, fields):
        self.name = name
        self.fields = fields
        self.width = sum(width for _, width in fields)

    def pack(self, values=None, **kwargs):
        values = dict(values or {}, **kwargs)
        word = 0
        for name, width in self.fields:
            value = int(values.get(name, 0))
            if value < 0 or value >= 1 << width:
                raise ValueError(f"{self.name}.{name} = {value} does not fit {width} bits")
            word = (word << width) | value
        return word

    def unpack(self, word):
        values = {}
        shift = self.width
        for name, width in self.fields:
            shift -= width
            values[name] = (word >> shift) & ((1 << width) - 1)
        return values


SUB = Struct("kyl_sub_t", [
    ("job", 7), ("job_class", 2), ("tag", 16), ("profile", 2), ("llr_map", 3),
    ("retry_list", 3), ("deadline", 32), ("buf_addr", 64), ("die", 8), ("page", 24),
    ("track_group", 8), ("track_en", 1), ("read_shift", 8), ("start_step", 5), ("iter_budget", 5)])

CPL = Struct("kyl_cpl_t", [
    ("job", 7), ("tag", 16), ("status", 4), ("job_class", 2), ("decoder", 2),
    ("final_step", 5), ("iterations", 5), ("syndrome_weight", 13), ("corr_0to1", 16),
    ("corr_1to0", 16), ("miscorrections", 4), ("wait_cycles", 32), ("exec_cycles", 32)])

# the types of cross-page parity grow at their most significant end
PAR_SUB = Struct("kyl_par_sub_t", [("par_even", 1), ("read_lost", 1), ("par_acc", 2),
                                   ("par_role", 2)] + SUB.fields)
PAR_CPL = Struct("kyl_par_cpl_t", [("par_lost", 8), ("par_failed", 8), ("par_added", 8),
                                   ("reserved", 6)] + CPL.fields)

SENSE_REQ = Struct("kyl_sense_req_t", [
    ("job", 7), ("die", 8), ("page", 24), ("offset_idx", 8), ("level_shift", 8), ("sense_idx", 2),
    ("transfer_only", 1), ("beats", 8), ("slot", 6), ("seq", 4), ("epoch", 8)])

LEVEL_UPDATE = Struct("kyl_level_update_t", [("group", 8), ("shift", 8)])

BEAT_TAG = Struct("kyl_beat_tag_t", [
    ("read_fail", 1), ("epoch", 8), ("seq", 4), ("sense_idx", 2), ("slot", 6)])

SCHED0 = Struct("kyl_sched_word0_t", [
    ("reserved", 16), ("aging_shift", 4), ("reserved_b", 4), ("credit_window", 8),
    ("soft_share", 8), ("weight3", 8), ("weight2", 8), ("weight1", 8), ("weight0", 8)])

SCHED_WORD0_RESET = SCHED0.pack(aging_shift=4, credit_window=16, soft_share=64)
SCHED_WORD1_RESET = (1 << 32) - 1


def sched_word1(masks):
    """Class masks of cores 0 to 7, core c in bits 4c+3:4c."""
    word = 0
    for core, mask in enumerate(masks):
        word |= (mask & 0xF) << (4 * core)
    return word


def llr_map_word(one_sense, three_sense):
    word = 0
    for index, value in enumerate(list(one_sense) + list(three_sense)):
        word |= (value & 0x1F) << (5 * index)
    return word


def retry_words(offsets):
    """The two table words of one retry list."""
    if len(offsets) > MAX_REREADS:
        raise ValueError("a retry list holds at most 15 offsets")
    padded = list(offsets) + [0] * (MAX_REREADS - len(offsets))
    first = len(offsets)
    for index in range(8):
        first |= (padded[index] & 0xFF) << (4 + 8 * index)
    second = 0
    for index in range(7):
        second |= (padded[8 + index] & 0xFF) << (8 * index)
    return first, second


def retry_list_of(first, second):
    length = first & 0xF
    offsets = [(first >> (4 + 8 * i)) & 0xFF for i in range(8)]
    offsets += [(second >> (8 * i)) & 0xFF for i in range(7)]
    return offsets[:length]


# registers
REG_ID = 0x000
REG_CTRL = 0x004
REG_EPOCH = 0x008
REG_TIME = 0x00C
REG_IRQ_STATUS = 0x010
REG_IRQ_ENABLE = 0x014
REG_IRQ_COAL_COUNT = 0x018
REG_IRQ_COAL_TIMER = 0x01C
REG_ERR_STATUS = 0x020
REG_ERR_JOB = 0x024
REG_RING_BASE_LO = 0x030
REG_RING_BASE_HI = 0x034
REG_RING_SIZE = 0x038
REG_RING_HEAD = 0x03C
REG_RING_TAIL = 0x040
REG_RING_STATUS = 0x044
REG_SLOT_QUOTA = 0x050
REG_SLOT_STATUS = 0x054
REG_TBL_ADDR = 0x060
REG_TBL_DATA0 = 0x064
REG_TBL_DATA1 = 0x068
REG_TBL_DATA2 = 0x06C
REG_COMMIT = 0x070
REG_BANK_STATUS = 0x074
REG_REFCOUNT = 0x078
REG_CORE_ENABLE = 0x080
REG_CORE_STATUS = 0x084
REG_ABORT = 0x090
REG_TRACK_CTRL = 0x100
REG_TRACK_WINDOW = 0x104
REG_TRACK_FRACTION = 0x108
REG_TRACK_FLOOR = 0x10C
REG_TRACK_STEP = 0x110
REG_TRACK_LIMITS = 0x114
REG_TRACK_GROUP = 0x118
REG_TRACK_SHIFT = 0x11C
REG_TRACK_ACC = 0x120
REG_TRACK_COUNT = 0x124

IRQ_CPL = 0x1
IRQ_ERROR = 0x2
IRQ_DRAIN = 0x4
IRQ_TRACK = 0x8

COUNTERS = {
    0x0A0: "completions", 0x0A4: "rejected", 0x0A8: "dup_id", 0x0AC: "tag_drops",
    0x0B0: "read_errors", 0x0B4: "miscorrections", 0x0B8: "dma_errors",
    0x0BC: "uncorrectable", 0x0C0: "hard_decodes", 0x0C4: "hard_fails", 0x0C8: "sense_reqs",
}

# counters of the tracking engine, kept by its model with the cycle of every event
TRACK_COUNTERS = {0x0CC: "samples", 0x0D0: "stale", 0x0D4: "changes"}
REG_CNT_TRACK_SAMPLES = 0x0CC
REG_CNT_TRACK_STALE = 0x0D0
REG_CNT_SHIFT_CHANGES = 0x0D4

# registers that the engine samples for every sample it checks
TRACK_CONFIG_REGISTERS = (REG_TRACK_CTRL, REG_TRACK_WINDOW, REG_TRACK_FRACTION, REG_TRACK_FLOOR,
                          REG_TRACK_STEP, REG_TRACK_LIMITS)
# registers whose read depends on the engine's timing
TRACK_WINDOW_REGISTERS = (REG_TRACK_SHIFT, REG_TRACK_ACC, REG_TRACK_COUNT)

# address: name, access, reset value, mask of the implemented bits
REGISTERS = {
    REG_ID: ("ID", "RO", 0x4B594C01, 0xFFFFFFFF),
    REG_CTRL: ("CTRL", "RW", 0, 0x1),
    REG_EPOCH: ("EPOCH", "RW", 0, 0xFF),
    REG_TIME: ("TIME", "RO", 0, 0xFFFFFFFF),
    REG_IRQ_STATUS: ("IRQ_STATUS", "W1C", 0, 0xF),
    REG_IRQ_ENABLE: ("IRQ_ENABLE", "RW", 0, 0xF),
    REG_IRQ_COAL_COUNT: ("IRQ_COAL_COUNT", "RW", 1, 0xFF),
    REG_IRQ_COAL_TIMER: ("IRQ_COAL_TIMER", "RW", 0, 0xFFFFFF),
    REG_ERR_STATUS: ("ERR_STATUS", "W1C", 0, 0x3),
    REG_ERR_JOB: ("ERR_JOB", "RO", 0, 0x7F),
    REG_RING_BASE_LO: ("RING_BASE_LO", "RW", 0, 0xFFFFFFC0),
    REG_RING_BASE_HI: ("RING_BASE_HI", "RW", 0, 0xFFFFFFFF),
    REG_RING_SIZE: ("RING_SIZE", "RW", 0, 0x1FFFF),
    REG_RING_HEAD: ("RING_HEAD", "RW", 0, 0x1FFFF),
    REG_RING_TAIL: ("RING_TAIL", "RO", 0, 0x1FFFF),
    REG_RING_STATUS: ("RING_STATUS", "RO", 0, 0xFFFF0001),
    REG_SLOT_QUOTA: ("SLOT_QUOTA", "RW", 48, 0x7F),
    REG_SLOT_STATUS: ("SLOT_STATUS", "RO", 64, 0x7F007F),
    REG_TBL_ADDR: ("TBL_ADDR", "RW", 0, 0x713FF),
    REG_TBL_DATA0: ("TBL_DATA0", "RW", 0, 0xFFFFFFFF),
    REG_TBL_DATA1: ("TBL_DATA1", "RW", 0, 0xFFFFFFFF),
    REG_TBL_DATA2: ("TBL_DATA2", "RW", 0, 0xFF),
    REG_COMMIT: ("COMMIT", "WO", None, 0x7),
    REG_BANK_STATUS: ("BANK_STATUS", "RO", 0, 0xF7F),
    REG_REFCOUNT: ("REFCOUNT", "RO", 0, 0xFF),
    REG_CORE_ENABLE: ("CORE_ENABLE", "RW", 0xFF, 0xFF),
    REG_CORE_STATUS: ("CORE_STATUS", "RO", 0x00FF, 0xFFFF),
    REG_ABORT: ("ABORT", "WO", None, 0x7F),
    REG_TRACK_CTRL: ("TRACK_CTRL", "RW", 0, 0x3),
    REG_TRACK_WINDOW: ("TRACK_WINDOW", "RW", 16, 0xFF),
    REG_TRACK_FRACTION: ("TRACK_FRACTION", "RW", 2, 0x1F),
    REG_TRACK_FLOOR: ("TRACK_FLOOR", "RW", 8, 0xFFFF),
    REG_TRACK_STEP: ("TRACK_STEP", "RW", 1, 0xF),
    REG_TRACK_LIMITS: ("TRACK_LIMITS", "RW", 0x10F0, 0xFFFF),
    REG_TRACK_GROUP: ("TRACK_GROUP", "RW", 0, 0xFF),
    REG_TRACK_SHIFT: ("TRACK_SHIFT", "RW", 0, 0xFF),
    REG_TRACK_ACC: ("TRACK_ACC", "RO", 0, 0xFFFFFFFF),
    REG_TRACK_COUNT: ("TRACK_COUNT", "RO", 0, 0xFF),
}
for _address, _name in COUNTERS.items():
    REGISTERS[_address] = ("CNT_" + _name.upper(), "RC", 0, 0xFFFFFFFF)
REGISTERS[REG_CNT_TRACK_SAMPLES] = ("CNT_TRACK_SAMPLES", "RC", 0, 0xFFFFFFFF)
REGISTERS[REG_CNT_TRACK_STALE] = ("CNT_TRACK_STALE", "RC", 0, 0xFFFFFFFF)
REGISTERS[REG_CNT_SHIFT_CHANGES] = ("CNT_SHIFT_CHANGES", "RC", 0, 0xFFFFFFFF)

REGISTER_NAMES = {name: address for address, (name, *_rest) in REGISTERS.items()}

# registers of cross-page parity, defined only in a model built with the feature
PAR_COUNTERS = {par.REG_CNT_PAR_COMMITS: "par_commits", par.REG_CNT_PAR_DROPS: "par_drops"}
PAR_REGISTERS = {
    par.REG_PAR_OPEN: ("PAR_OPEN", "WO", None, 0x3),
    par.REG_PAR_CLOSE: ("PAR_CLOSE", "WO", None, 0x3),
}
for _acc in range(par.NUM_ACC):
    PAR_REGISTERS[par.REG_PAR_STATUS + 4 * _acc] = (f"PAR_STATUS{_acc}", "RO", par.PAR_STATUS_RESET,
                                                    0x7FFF07)
    PAR_REGISTERS[par.REG_PAR_COUNTS + 4 * _acc] = (f"PAR_COUNTS{_acc}", "RO", 0, 0xFFFFFF)
for _address, _name in PAR_COUNTERS.items():
    PAR_REGISTERS[_address] = ("CNT_" + _name.upper(), "RC", 0, 0xFFFFFFFF)


def header_fields(hdr0, hdr1):
    (_, meta_bytes, user_bytes, hard_words, soft_count, kb, nb, mb,
     z_sel) = unpack_fields(hdr0, HDR0_WIDTHS)
    values = unpack_fields(hdr1, HDR1_WIDTHS)
    thresholds = list(reversed(values[1:9]))
    sweep_limit, bf_weight, ms_offset = values[9:12]
    return dict(meta_bytes=meta_bytes, user_bytes=user_bytes, hard_words=hard_words,
                soft_count=soft_count, kb=kb, nb=nb, mb=mb, z_sel=z_sel, thresholds=thresholds,
                sweep_limit=sweep_limit, bf_weight=bf_weight, ms_offset=ms_offset)


def header_refusal(hdr0, hdr1):
    """Reason a profile commit is refused, or None."""
    h = header_fields(hdr0, hdr1)
    if h["z_sel"] > 2:
        return "Z select above 2"
    z = 64 << h["z_sel"]
    if h["mb"] == 0 or h["mb"] > 20:
        return "mb out of range"
    if h["nb"] == 0 or h["nb"] > 160:
        return "nb out of range"
    if h["nb"] * z > 38912:
        return "N above 38,912"
    if h["kb"] == 0 or h["kb"] >= h["nb"]:
        return "kb out of range"
    if h["soft_count"] == 0 or h["soft_count"] > 1024:
        return "soft count out of range"
    if h["hard_words"] == 0 or h["hard_words"] > 512:
        return "hard words out of range"
    if h["sweep_limit"] == 0 or h["sweep_limit"] > 16:
        return "sweep limit out of range"
    if 0 in h["thresholds"]:
        return "zero threshold"
    if (h["kb"] * z) // 8 < h["user_bytes"] + h["meta_bytes"] + 4:
        return "information part too small"
    return None


def soft_list_of(words, count):
    """Soft list entries (layer, column, shift) from the store words, layers counted by flags."""
    entries = []
    layer = 0
    for index in range(count):
        word = words.get(64 + index // 4, 0)
        last, shift, column = unpack_fields(word >> (17 * (index % 4)), SOFT_ENTRY_WIDTHS)
        entries.append((layer, column, shift))
        layer += last
    return entries


def profile_from_words(words):
    """The code a core decodes with, from the header and both lists of a profile bank."""
    h = header_fields(words.get(0, 0), words.get(1, 0))
    hard_list = [decode_hard_word(words.get(512 + i, 0)) for i in range(h["hard_words"])]
    base = sorted({(row, col, shift) for col, pairs, _ in hard_list for row, shift in pairs})
    soft_list = soft_list_of(words, h["soft_count"])
    return Profile(z=64 << h["z_sel"], mb=h["mb"], nb=h["nb"], kb=h["kb"],
                   user_bytes=h["user_bytes"], meta_bytes=h["meta_bytes"], base=base,
                   ms_offset=h["ms_offset"], bf_weight=h["bf_weight"],
                   sweep_limit=h["sweep_limit"], thresholds=h["thresholds"], hard_list=hard_list,
                   soft_list=soft_list)


def beats_of(n):
    return -(-n // 512)


def data_beats(nbytes):
    return -(-nbytes // BEAT_BYTES)


def last_strobe(nbytes):
    rest = nbytes % BEAT_BYTES
    return (1 << BEAT_BYTES) - 1 if rest == 0 else (1 << rest) - 1


def bits_to_beats(bits, beats):
    padded = np.zeros(beats * 512, dtype=np.uint8)
    padded[:len(bits)] = bits
    raw = np.packbits(padded, bitorder="little").tobytes()
    return [int.from_bytes(raw[64 * k:64 * (k + 1)], "little") for k in range(beats)]


def burst_violations(awid, address, length, size, burst, cache, prot):
    """Rules of the interface document that one AW transfer breaks, as text."""
    broken = []
    beats = length + 1
    if size != 6 or burst != 1 or cache != 0b0011 or prot != 0:
        broken.append(f"size {size} burst {burst} cache {cache:#06b} prot {prot:#05b}, "
                      f"expected 6, INCR, 0011, 000")
    if address & 0x3F:
        broken.append("address not 64-byte aligned")
    if awid not in (0, 1):
        broken.append(f"id {awid}")
    if awid == 0 and beats > 16:
        broken.append(f"{beats} beats")
    if awid == 1 and beats != 1:
        broken.append(f"ring write of {beats} beats")
    if (address & 0xFFF) + BEAT_BYTES * beats > 0x1000:
        broken.append(f"{beats} beats cross a 4 KB boundary")
    return broken


def ring_record(cpl_word, phase, width=CPL.width):
    """The 64 bytes of one ring entry; with parity the completion takes bytes 0 to 22."""
    size = -(-width // 8)
    body = bytearray(cpl_word.to_bytes(size, "little")) + bytearray(RING_RECORD_BYTES - size)
    body[63] = 0x80 if phase else 0
    return bytes(body)


class Value:
    """An expected field: one value, a set of values, or anything (None)."""

    def __init__(self, exact=None, choices=None, reason=""):
        self.exact = exact
        self.choices = choices
        self.reason = reason

    def accepts(self, seen):
        if self.choices is not None:
            return seen in self.choices
        if self.exact is None:
            return True
        return seen == self.exact

    def __repr__(self):
        if self.choices is not None:
            return "one of " + ", ".join(str(c) for c in sorted(self.choices))
        return "any" if self.exact is None else str(self.exact)


@dataclass
class Binding:
    profile_bank: int
    profile_gen: int
    llr_bank: int
    retry_bank: int


@dataclass
class Output:
    """The data writes of one zero-syndrome decode, and what the job looked like after it."""
    step: int
    decoder: int
    check: object
    beats: dict
    state: tuple = None
    first_aw_cycle: int = None
    last_b_cycle: int = None
    writes_seen: dict = field(default_factory=dict)
    dma_error: bool = False
    verdict: object = None


@dataclass
class StepRecord:
    """One read of the ladder (three packets for the soft attempt) and the decodes of its data."""
    step: int
    offset_idx: int
    request: dict = None
    request_cycle: int = None
    read_in_cycle: int = None
    read_error: bool = False
    decode: object = None
    soft: object = None
    outputs: list = field(default_factory=list)
    requests: list = field(default_factory=list)
    sensings: dict = field(default_factory=dict)
    failed_packets: int = 0

    @property
    def packets(self):
        return 3 if self.step == STEP_SOFT else 1

    # the last output of the step, for tests written before the soft steps
    @property
    def beats(self):
        return self.outputs[-1].beats if self.outputs else None

    @property
    def check(self):
        return self.outputs[-1].check if self.outputs else None

    @property
    def first_aw_cycle(self):
        return self.outputs[-1].first_aw_cycle if self.outputs else None

    @property
    def last_b_cycle(self):
        return self.outputs[-1].last_b_cycle if self.outputs else None

    @property
    def writes_seen(self):
        return self.outputs[-1].writes_seen if self.outputs else {}


class Table:
    def __init__(self, table_id):
        self.table_id = table_id
        self.words = [dict(), dict()]
        self.current = 0
        self.generation = [0, 0]
        self.valid = [False, False]
        self.refcount = [0, 0]
        self.serial = [0, 0]
        if table_id == TABLE_SCHED:
            for bank in (0, 1):
                self.words[bank] = {0: SCHED_WORD0_RESET, 1: SCHED_WORD1_RESET}


class Job:
    def __init__(self, sub, binding, profile, retry, admit_cycle):
        self.sub = sub
        self.id = sub["job"]
        self.binding = binding
        self.profile = profile
        self.offsets = retry
        self.admit_cycle = admit_cycle
        self.step = sub["start_step"]
        self.steps = []
        self.last_decode = None
        self.miscorrections = 0
        self.expected = None
        self.abort_requested = False
        self.slot = None
        self.slots = []
        self.done = False
        self.outputs = []
        self.prefixes = []
        self.reject_reason = None
        self.completion = None
        self.level_shift = 0
        self.par_weight = 0

    @property
    def par_role(self):
        return self.sub.get("par_role", par.ROLE_NONE)

    @property
    def par_acc(self):
        return self.sub.get("par_acc", 0)

    @property
    def read_lost(self):
        return bool(self.sub.get("read_lost", 0))

    @property
    def host(self):
        return self.sub["job_class"] == CLASS_HOST

    @property
    def buf_addr(self):
        return self.sub["buf_addr"]


class BlockModel:
    """With parity set the model is that of the build with cross-page parity: its submission and
    completion types, registers, admission rules, member streams and combine jobs."""

    def __init__(self, codec, soft_cores=0, parity=False):
        self.codec = codec
        self.soft_cores = soft_cores
        self.parity_on = parity
        self.registers = {**REGISTERS, **(PAR_REGISTERS if parity else {})}
        self.counter_names = {**COUNTERS, **(PAR_COUNTERS if parity else {})}
        self.sub_type = PAR_SUB if parity else SUB
        self.cpl_type = PAR_CPL if parity else CPL
        self.reset()

    # reset
    def reset(self):
        self.regs = {address: spec[2] for address, spec in self.registers.items()
                     if spec[2] is not None}
        self.tables = [Table(t) for t in range(NUM_TABLES)]
        self.jobs = {}
        # packets of failed reads still outstanding after their job completed, by request
        self.late_packets = {}
        self.counters = {name: [0, 0] for name in self.counter_names.values()}
        self.irq_cpl_count = 0
        self.ring_tail = 0
        self.ring_issue = 0
        self.ring_sent = 0
        self.ring_pending = []
        self.ring_stopped = False
        self.ring_entry = 0
        self.profile_cache = {}
        self.track = TrackModel()
        self.parity = par.ParityModel() if self.parity_on else None
        # states the accumulators may be in besides self.parity, each with the members whose
        # commit an abort may have stopped
        self.parity_alternatives = []

    def count(self, name, low=1, high=None):
        low_high = self.counters[name]
        low_high[0] = min(low_high[0] + low, 0xFFFFFFFF)
        low_high[1] = min(low_high[1] + (low if high is None else high), 0xFFFFFFFF)

    # tables
    def bank_profile(self, table_id, bank):
        table = self.tables[table_id]
        key = (table_id, bank, table.serial[bank])
        if key not in self.profile_cache:
            self.profile_cache[key] = profile_from_words(table.words[bank])
        return self.profile_cache[key]

    def retry_list(self, bank, index):
        words = self.tables[TABLE_RETRY].words[bank]
        return retry_list_of(words.get(2 * index, 0), words.get(2 * index + 1, 0))

    def table_write_refusal(self):
        address = self.regs[REG_TBL_ADDR]
        table_id = (address >> 16) & 7
        bank = (address >> 12) & 1
        index = address & 0x3FF
        if table_id not in TABLE_WORDS or index >= TABLE_WORDS[table_id]:
            return "index outside the table"
        table = self.tables[table_id]
        if table.current == bank:
            return "bank is current"
        if self.refcount_of(table_id, bank) != 0:
            return "reference count not zero"
        return None

    def refcount_of(self, table_id, bank):
        if table_id >= NUM_TABLES:
            return 0
        return self.tables[table_id].refcount[bank]

    def store_table_word(self):
        address = self.regs[REG_TBL_ADDR]
        table_id = (address >> 16) & 7
        bank = (address >> 12) & 1
        index = address & 0x3FF
        word = (self.regs[REG_TBL_DATA0] | (self.regs[REG_TBL_DATA1] << 32) |
                ((self.regs[REG_TBL_DATA2] & 0xFF) << 64))
        table = self.tables[table_id]
        table.words[bank][index] = word
        table.serial[bank] += 1
        if table_id < NUM_PROFILES:
            table.valid[bank] = False
        self.regs[REG_TBL_ADDR] = (address & ~0x3FF) | ((index + 1) & 0x3FF)

    def commit_refusal(self, table_id):
        if table_id not in TABLE_WORDS:
            return "no such table"
        if table_id < NUM_PROFILES:
            table = self.tables[table_id]
            other = 1 - table.current
            return header_refusal(table.words[other].get(0, 0), table.words[other].get(1, 0))
        return None

    def commit(self, table_id):
        table = self.tables[table_id]
        other = 1 - table.current
        table.current = other
        if table_id < NUM_PROFILES:
            table.generation[other] = (table.generation[other] + 1) & 0xFF
            table.valid[other] = True

    def bank_status(self):
        value = 0
        for t, table in enumerate(self.tables):
            value |= table.current << t
        for p in range(NUM_PROFILES):
            table = self.tables[p]
            value |= int(table.valid[table.current]) << (8 + p)
        return value

    # registers
    def write_refusal(self, address, data, live_ids=None, pending_parity=()):
        """Reason an APB write is refused, or None. live_ids overrides the set of live jobs, and
        pending_parity holds the accumulators named as member or combine by a submission
        transferred in the cycle before the first access cycle."""
        data &= 0xFFFFFFFF
        if address not in self.registers:
            return "undefined address"
        _, access, _, _ = self.registers[address]
        if access in ("RO", "RC"):
            return "read-only register"
        ring_on = self.regs[REG_CTRL] & 1
        if address in (REG_RING_BASE_LO, REG_RING_BASE_HI, REG_RING_SIZE) and ring_on:
            return "ring registers are locked while the ring is enabled"
        if address == REG_RING_SIZE:
            size = data & 0x1FFFF
            if size < 2 or size > 65536 or size & (size - 1):
                return "ring size not a power of two from 2 to 65,536"
        if address == REG_SLOT_QUOTA and not 3 <= (data & 0x7F) <= 64:
            return "quota outside 3 to 64"
        if address == REG_CORE_ENABLE and data & 0x3F == 0:
            return "no hard core left enabled"
        if address == REG_ABORT:
            live = self.jobs if live_ids is None else live_ids
            if (data & 0x7F) not in live:
                return "job not live"
        if address == REG_TRACK_WINDOW and data & 0xFF == 0:
            return "tracking window of 0"
        if address == REG_TRACK_FRACTION and data & 0x1F > 16:
            return "tracking fraction above 16"
        if address == REG_TRACK_STEP and data & 0xF == 0:
            return "tracking step of 0"
        if address == REG_TRACK_LIMITS and to_signed(data) > to_signed(data >> 8):
            return "lower tracking limit above the upper one"
        if address == REG_TBL_DATA2:
            return self.table_write_refusal()
        if address == REG_COMMIT:
            return self.commit_refusal(data & 7)
        if self.parity_on and address in (par.REG_PAR_OPEN, par.REG_PAR_CLOSE):
            return self.parity.open_refusal(data & 3, pending_parity)
        return None

    def apply_write(self, address, data):
        data &= 0xFFFFFFFF
        _, access, _, mask = self.registers[address]
        if self.parity_on and address == par.REG_PAR_OPEN:
            for model in self.parity_models():
                model.open(data & 3)
            return
        if self.parity_on and address == par.REG_PAR_CLOSE:
            for model in self.parity_models():
                model.close(data & 3)
            return
        if address == REG_ABORT:
            if (data & 0x7F) in self.jobs:
                self.abort(self.jobs[data & 0x7F])
            return
        if address == REG_TBL_DATA2:
            self.regs[REG_TBL_DATA2] = data & mask
            self.store_table_word()
            return
        if address == REG_COMMIT:
            self.commit(data & 7)
            return
        if address == REG_TRACK_SHIFT:
            self.track.firmware_write(self.regs[REG_TRACK_GROUP], data & mask)
            return
        if access == "W1C":
            self.regs[address] &= ~data & mask
            if address == REG_IRQ_STATUS and data & 1:
                self.irq_cpl_count = 0
            return
        if address == REG_CTRL and (self.regs[REG_CTRL] & 1) and not (data & 1):
            self.ring_stopped = False
        if address == REG_CTRL and not (self.regs[REG_CTRL] & 1) and data & 1:
            self.ring_issue = self.ring_sent = self.ring_tail
        self.regs[address] = data & mask
        if address in TRACK_CONFIG_REGISTERS:
            self.track.configure(self.track_config())

    def track_config(self):
        regs = self.regs
        return TrackConfig.from_registers(regs[REG_TRACK_CTRL], regs[REG_TRACK_WINDOW],
                                          regs[REG_TRACK_FRACTION], regs[REG_TRACK_FLOOR],
                                          regs[REG_TRACK_STEP], regs[REG_TRACK_LIMITS])

    def reg_write(self, address, data, live_ids=None, pending_parity=()):
        """Apply an APB write unless it is refused; returns the refusal reason or None."""
        reason = self.write_refusal(address, data, live_ids, pending_parity)
        if reason is None:
            self.apply_write(address, data)
        return reason

    def reg_read(self, address, seen=None):
        """Expected value (a Value) and refusal reason of an APB read at a quiet moment. The
        tracking counters and window are read in the engine's current cycle; seen is the value
        read, which decides the events that a tracking counter read takes off."""
        if address not in self.registers:
            return Value(), "undefined address"
        name, access, _, mask = self.registers[address]
        if access == "WO":
            return Value(0), None
        if address in TRACK_COUNTERS:
            counter = TRACK_COUNTERS[address]
            low, high = self.track.counter_window(counter, self.track.now)
            self.track.counter_taken(counter, low if seen is None else seen, self.track.now)
            return (Value(low) if low == high else
                    Value(choices=set(range(low, high + 1)), reason="events of the last cycles")), None
        if address == REG_TRACK_SHIFT:
            return Value(to_bits(self.track.shift_of(self.regs[REG_TRACK_GROUP]))), None
        if address in (REG_TRACK_ACC, REG_TRACK_COUNT):
            a, b, count = self.track.groups[self.regs[REG_TRACK_GROUP]].values()
            return Value(a | b << 16 if address == REG_TRACK_ACC else count), None
        if address == REG_IRQ_STATUS and self.track.recent_change(self.track.now):
            value = self.regs[address] & mask
            return Value(choices={value, value & ~IRQ_TRACK}, reason="a shift change"), None
        if access == "RC":
            low, high = self.counters[self.counter_names[address]]
            self.counters[self.counter_names[address]] = [0, 0]
            if low == high:
                return Value(low), None
            return Value(choices=set(range(low, high + 1))), None
        if address == REG_TIME:
            return Value(), None
        if self.parity_on and par.REG_PAR_STATUS <= address < par.REG_PAR_STATUS + 32:
            return self.parity_read(address, seen), None
        if address == REG_BANK_STATUS:
            return Value(self.bank_status()), None
        if address == REG_REFCOUNT:
            tbl = self.regs[REG_TBL_ADDR]
            return Value(self.refcount_of((tbl >> 16) & 7, (tbl >> 12) & 1)), None
        if address == REG_SLOT_STATUS:
            held = sum(len(job.slots) for job in self.jobs.values())
            background = sum(len(job.slots) for job in self.jobs.values() if not job.host)
            # a slot stays held until the packet into it ends
            held += len(self.late_packets)
            background += sum(not job.host for job, _ in self.late_packets.values())
            return Value((NUM_SLOTS - held) | (background << 16)), None
        if address == REG_RING_TAIL:
            return Value(self.ring_tail & 0x1FFFF), None
        if address == REG_RING_STATUS:
            return Value(int(self.ring_stopped) | (self.ring_entry << 16)), None
        if address == REG_CORE_STATUS:
            return Value(self.regs[REG_CORE_ENABLE] & 0xFF), None
        return Value(self.regs[address] & mask), None

    def irq_level(self):
        return bool(self.regs[REG_IRQ_STATUS] & self.regs[REG_IRQ_ENABLE])

    # read-level tracking
    def is_track_sample(self, job, record):
        return record["status"] == STATUS_OK and record["final_step"] == 0 and \
            bool(job.sub.get("track_en"))

    def track_completion(self, job, record, entry):
        """A completion record entered the queue in cycle entry; returns its sample or None."""
        if not self.is_track_sample(job, record):
            return None
        return self.track.completion(entry, job.sub.get("track_group", 0),
                                     job.sub.get("read_shift", 0), record["corr_0to1"],
                                     record["corr_1to0"], job=job.id)

    def track_end_of_cycle(self):
        self.track.end_of_cycle()
        if self.track.irq_set:
            self.track.irq_set = False
            self.regs[REG_IRQ_STATUS] |= IRQ_TRACK

    def set_error(self, bit):
        self.regs[REG_ERR_STATUS] |= bit
        self.regs[REG_IRQ_STATUS] |= 2

    def note_completion_entered(self):
        self.count("completions")
        self.irq_cpl_count += 1
        threshold = self.regs[REG_IRQ_COAL_COUNT] or 1
        if self.irq_cpl_count >= threshold:
            self.regs[REG_IRQ_STATUS] |= 1

    # admission
    def submit(self, sub, cycle=0, live_ids=None):
        """Admit one submission. Returns ('dup', None), ('rejected', job) or ('admitted', job)."""
        job_id = sub["job"]
        live = self.jobs if live_ids is None else live_ids
        if job_id in live:
            self.count("dup_id")
            self.regs[REG_ERR_JOB] = job_id
            self.set_error(1)
            return "dup", None

        profile_table = self.tables[sub["profile"]]
        retry_bank = self.tables[TABLE_RETRY].current
        binding = Binding(profile_table.current, profile_table.generation[profile_table.current],
                          self.tables[TABLE_LLR].current, retry_bank)
        offsets = self.retry_list(retry_bank, sub["retry_list"])
        reason = None
        if not profile_table.valid[profile_table.current]:
            reason = "profile bank not valid"
        elif sub["iter_budget"] == 0 or sub["iter_budget"] > MAX_ITER:
            reason = "iteration budget"
        elif sub["buf_addr"] & 0x3F:
            reason = "buffer not aligned"
        elif sub.get("par_role", 0) != par.ROLE_COMBINE and (sub["start_step"] > STEP_SOFT or (
                1 <= sub["start_step"] <= MAX_REREADS and sub["start_step"] > len(offsets))):
            reason = "start step"
        profile = None if reason else self.bank_profile(sub["profile"], binding.profile_bank)
        if self.parity_on and reason is None and sub.get("par_role", 0) == par.ROLE_COMBINE:
            self.combine_state(Job(sub, binding, profile, offsets, cycle))
        if self.parity_on and reason is None:
            reason = self.parity.admission_refusal(
                sub.get("par_role", 0), sub.get("par_acc", 0), sub.get("read_lost", 0),
                beats_of(profile.n), self.map_word(binding.llr_bank, sub["llr_map"]))
        job = Job(sub, binding, profile, offsets, cycle)
        job.reject_reason = reason
        if sub.get("track_en"):
            job.level_shift = self.track.shift_of(sub.get("track_group", 0))
        self.jobs[job_id] = job
        if reason:
            self.count("rejected")
            self.finish(job, STATUS_REJECTED)
            return "rejected", job

        profile_table.refcount[binding.profile_bank] += 1
        self.tables[TABLE_LLR].refcount[binding.llr_bank] += 1
        self.tables[TABLE_RETRY].refcount[binding.retry_bank] += 1
        if self.parity_on and job.par_role != par.ROLE_NONE:
            for model in self.parity_models():
                model.admit(job.id, job.par_role, job.par_acc)
            if job.par_role == par.ROLE_COMBINE:
                job.step = STEP_SOFT
                job.par_weight = self.parity.weight(
                    job.par_acc, self.map_word(binding.llr_bank, sub["llr_map"]))
        if job.step == STEP_SOFT and not self.soft_cores:
            self.finish(job, STATUS_UNCORRECTABLE)
        return "admitted", job

    # ladder
    def expected_request(self, job):
        """Fields of the next sense request of a job, slot and sequence left out. The sensings of
        the soft attempt may come in any order, so sense_idx is then the set still to come."""
        step = job.step
        fields = dict(job=job.id, die=job.sub["die"], page=job.sub["page"],
                      offset_idx=0 if step in (0, STEP_SOFT) else job.offsets[step - 1],
                      level_shift=to_bits(job.level_shift), sense_idx=0,
                      transfer_only=int(step == 0), beats=beats_of(job.profile.n),
                      epoch=self.regs[REG_EPOCH])
        if step == STEP_SOFT:
            record = job.steps[-1] if job.steps and job.steps[-1].step == STEP_SOFT else None
            asked = {r["sense_idx"] for r in record.requests} if record else set()
            fields["sense_idx"] = {0, 1, 2} - asked
        return fields

    def read_open(self, job):
        """The job's current read has requests still to come or packets still open."""
        if not job.steps or job.steps[-1].read_in_cycle is not None:
            return False
        return True

    def request_issued(self, job, request, cycle):
        record = job.steps[-1] if job.steps else None
        if record is None or record.read_in_cycle is not None or record.step != job.step or \
                len(record.requests) >= record.packets:
            record = StepRecord(job.step, request["offset_idx"], request, cycle)
            job.steps.append(record)
            if job.step == STEP_SOFT:
                job.slot = None
                job.slots = []
        record.requests.append(request)
        if job.slot is None:
            job.slot = request["slot"]
        if request["slot"] not in job.slots:
            job.slots.append(request["slot"])
        self.count("sense_reqs")
        return record

    def packet_done(self, job, request, bits, read_error=False, cycle=None):
        """One packet of the job's current read ended. Returns the step record once the whole read
        is in or has failed, else None."""
        record = job.steps[-1]
        record.sensings[request["sense_idx"]] = bits
        if read_error:
            # the counter counts failed packets, three of them at most for a soft attempt
            record.failed_packets += 1
            self.count("read_errors")
        if record.read_error:
            return None
        if read_error:
            # the read ends at its first failed packet, whatever packets of it are outstanding
            return self.read_done(job, read_error=True, cycle=cycle, counted=True)
        if self.read_cut(job, record):
            return self.read_done(job, read_error=record.failed_packets > 0, cycle=cycle,
                                  counted=True)
        if len(record.sensings) < record.packets:
            return None
        reads = [record.sensings[k] for k in sorted(record.sensings)]
        return self.read_done(job, y=reads[0], read_error=record.failed_packets > 0, cycle=cycle,
                              sensings=reads, counted=True)

    def read_cut(self, job, record):
        """An aborted soft attempt that is still gathering requests no further sensing, so its
        read ends with the last packet it requested."""
        return job.abort_requested and not job.done and record.step == STEP_SOFT and \
            record.read_in_cycle is None and len(record.sensings) == len(record.requests)

    def read_done(self, job, y=None, read_error=False, cycle=None, sensings=None, counted=False):
        """The read of the job's current step has ended; returns the step record."""
        record = job.steps[-1]
        record.read_in_cycle = cycle
        if read_error:
            record.read_error = True
            if not counted:
                self.count("read_errors")
            self.finish(job, STATUS_READ_ERROR, failed_step=record.step)
            return record
        if job.abort_requested:
            self.finish(job, STATUS_ABORTED, failed_step=record.step)
            return record

        job.prefixes = [self.prefix(job)]
        if record.step == STEP_SOFT:
            reads = sensings if sensings is not None else [y, y, y]
            llr = self.soft_llrs(job, reads)
            if self.soft_decode(job, record, llr, reads[0]):
                return record
            self.finish(job, STATUS_UNCORRECTABLE)
            return record

        self.count("hard_decodes")
        result = self.codec.decode(job.profile, y)
        record.decode = result
        job.last_decode = (DECODER_HARD, record.step, result.sweeps, result.syndrome_weight)
        if result.success:
            check = self.post_check(job, result.x, y)
            self.add_output(job, record, DECODER_HARD, check, result.x)
            if check.crc_ok:
                self.finish(job, STATUS_OK, check=check)
                return record
        else:
            self.count("hard_fails")
        job.prefixes.append(self.prefix(job))

        if self.soft_cores:
            llr = self.llr_map(job).map_one(y)
            if self.soft_decode(job, record, llr, y):
                return record

        if job.step < len(job.offsets):
            job.step += 1
        elif self.soft_cores:
            job.step = STEP_SOFT
        else:
            self.finish(job, STATUS_UNCORRECTABLE)
        return record

    def llr_map(self, job):
        from .soft import LlrMap
        words = self.tables[TABLE_LLR].words[job.binding.llr_bank]
        return LlrMap.from_word(words.get(job.sub["llr_map"], 0) & ((1 << 50) - 1))

    def map_word(self, bank, index):
        """An LLR map word as the profile store keeps it: bits 65:0 with the feature."""
        word = self.tables[TABLE_LLR].words[bank].get(index, 0)
        return word & par.MAP_KEPT_MASK if self.parity_on else word & ((1 << 50) - 1)

    # cross-page parity
    def is_member(self, job):
        return self.parity_on and job.par_role == par.ROLE_MEMBER

    def is_combine(self, job):
        return self.parity_on and job.par_role == par.ROLE_COMBINE

    def post_check(self, job, x, read0):
        if self.parity_on and job.sub.get("par_even"):
            return self.codec.check(job.profile, x, read0, even=True)
        return self.codec.check(job.profile, x, read0)

    def soft_llrs(self, job, reads):
        """Channel LLRs of a soft attempt, with the accumulator and bound weight of a combine;
        reads is None for a combine whose read is lost."""
        if not self.is_combine(job):
            return self.llr_map(job).map_three(*reads[:3])
        image = self.combine_state(job).accs[job.par_acc].image_bits(job.profile.n)
        return par.combining_llrs(self.map_word(job.binding.llr_bank, job.sub["llr_map"]),
                                  None if reads is None else reads[:3], image, job.par_weight)

    def parity_models(self):
        return [self.parity] + self.parity_alternatives_only()

    def parity_alternatives_only(self):
        return [model for _, model in self.parity_alternatives]

    def keep_parity(self, keep):
        """Keep the states for which keep(undone jobs, model) holds; the first one kept becomes
        the state the model goes on from."""
        states = [(frozenset(), self.parity)] + self.parity_alternatives
        states = [state for state in states if keep(*state)]
        if not states:
            raise AssertionError("no state of the accumulators fits what was seen")
        _, self.parity = states[0]
        self.parity_alternatives = [(undone - states[0][0], model) for undone, model in states[1:]]

    def fork_parity(self, job):
        """An abort that meets a member's decision: the member's commit may not have happened."""
        if job.id not in self.parity.commits_of:
            return
        forks = []
        for undone, model in [(frozenset(), self.parity)] + self.parity_alternatives:
            other = model.copy()
            other.undo_commit(job.id)
            forks.append((undone | {job.id}, other))
        self.parity_alternatives += forks

    def parity_read(self, address, seen=None):
        """PAR_STATUS or PAR_COUNTS over every state the accumulators may be in; a seen value
        keeps only the states that give it."""
        offset = address - par.REG_PAR_STATUS
        acc = (offset % 16) // 4

        def value(model):
            return model.status(acc) if offset < 16 else model.counts_word(acc)
        values = {value(model) for model in self.parity_models()}
        if seen is not None and seen in values:
            self.keep_parity(lambda _undone, model: value(model) == seen)
        if len(values) == 1:
            return Value(values.pop())
        return Value(choices=values, reason="an abort met a member's commit")

    def combine_state(self, job):
        """The one state of the accumulator that a combine decodes with."""
        if self.parity_alternatives:
            acc = job.par_acc
            images = {(m.accs[acc].counts(), m.accs[acc].fresh,
                       m.accs[acc].image().tobytes()) for m in self.parity_models()}
            if len(images) > 1:
                raise ValueError(f"accumulator {acc} is in one of {len(images)} states; a read "
                                 "of its counts must tell them apart before a combine")
        return self.parity

    def member_stream(self, job, step, x, crc_ok, failed=False):
        for model in self.parity_alternatives_only():
            model.stream(job.id, job.par_acc, step, x, crc_ok, failed)
        verdict = self.parity.stream(job.id, job.par_acc, step, x, crc_ok, failed)
        self.count("par_commits" if verdict.committed else "par_drops")
        return verdict

    def lost_read(self, job, cycle=None):
        """The read event of a combine whose read is lost: no sensing and no slot, and the soft
        decode runs on channel LLRs of 0."""
        if not (self.is_combine(job) and job.read_lost):
            raise ValueError(f"job {job.id} is not a combine with its read lost")
        record = StepRecord(STEP_SOFT, 0, None, cycle)
        job.steps.append(record)
        record.read_in_cycle = cycle
        if job.abort_requested:
            self.finish(job, STATUS_ABORTED, failed_step=STEP_SOFT)
            return record
        job.prefixes = [self.prefix(job)]
        if not self.soft_decode(job, record, self.soft_llrs(job, None), None):
            self.finish(job, STATUS_UNCORRECTABLE)
        return record

    def soft_decode(self, job, record, llr, read0):
        """A soft decode of the step's data; True when it completes the job with status ok."""
        result = self.codec.soft_decode(job.profile, llr, job.sub["iter_budget"])
        record.soft = result
        weight = 0 if result.success else result.syndrome_weight
        job.last_decode = (DECODER_SOFT, record.step, result.iterations, weight)
        if result.success:
            check = self.post_check(job, result.x, read0)
            self.add_output(job, record, DECODER_SOFT, check, result.x)
            if check.crc_ok:
                self.finish(job, STATUS_OK, check=check)
                return True
        elif self.is_member(job) and record.step == STEP_SOFT:
            # the failed decode of the ladder's last step streams x_B and writes no host memory
            check = self.post_check(job, result.x, read0)
            record.verdict = self.member_stream(job, record.step, result.x, check.crc_ok,
                                                failed=True)
        job.prefixes.append(self.prefix(job))
        return False

    def prefix(self, job):
        """What a record of the job says if it ends here: decoder, step, iterations, weight and
        miscorrections."""
        if job.last_decode is None:
            return (DECODER_NONE, job.step, 0, 0, job.miscorrections)
        decoder, step, iterations, weight = job.last_decode
        return (decoder, step, iterations, weight, job.miscorrections)

    def add_output(self, job, record, decoder, check, x=None):
        # a bad CRC is counted before the state is kept, so that a DMA error of this output
        # leaves the miscorrection counted
        if not check.crc_ok:
            job.miscorrections = min(job.miscorrections + 1, 15)
            self.count("miscorrections")
        output = Output(record.step, decoder, check, self.output_beats(job, check.data))
        if self.is_member(job):
            output.verdict = self.member_stream(job, record.step, x, check.crc_ok)
        output.state = (job.last_decode, job.miscorrections,
                        {name: list(value) for name, value in self.counters.items()})
        record.outputs.append(output)
        job.outputs.append(output)
        return output

    def output_beats(self, job, data):
        beats = {}
        nbytes = len(data)
        for k in range(data_beats(nbytes)):
            chunk = data[BEAT_BYTES * k:BEAT_BYTES * (k + 1)]
            strobe = last_strobe(nbytes) if k == data_beats(nbytes) - 1 else (1 << 64) - 1
            beats[job.buf_addr + BEAT_BYTES * k] = (int.from_bytes(chunk.ljust(64, b"\0"),
                                                                   "little"), strobe)
        return beats

    def dma_error(self, job, output=None):
        """A data write of one output of the job had an error response. The job completes with
        status DMA error at that output's decode, and the decodes the model ran after it never
        happen."""
        output = output or job.outputs[-1]
        self.count("dma_errors")
        if output.dma_error:
            return
        output.dma_error = True
        record = next(r for r in job.steps if output in r.outputs)
        if record is not job.steps[-1]:
            raise AssertionError(f"job {job.id}: DMA error after the job went on to another read")
        if output is not job.outputs[-1] or not job.done or \
                job.expected["status"].exact != STATUS_OK:
            job.last_decode, job.miscorrections, counters = output.state
            dma_errors = self.counters["dma_errors"]
            self.counters = {name: list(value) for name, value in counters.items()}
            self.counters["dma_errors"] = dma_errors
            del job.outputs[job.outputs.index(output) + 1:]
            del record.outputs[record.outputs.index(output) + 1:]
            if output.decoder == DECODER_HARD:
                # the one-sense decode of the read waits for this output, so it never runs
                record.soft = None
            if self.is_member(job) and not (output.verdict and output.verdict.committed):
                for model in self.parity_models():
                    model.undo_commit(job.id)
        job.step = record.step
        self.finish(job, STATUS_DMA_ERROR)

    def abort(self, job):
        """ABORT of a live job. A read still outstanding ends the job when its requested packets
        end; a read that waits for its slot requests nothing, so the job completes aborted at once;
        a job whose read is in completes aborted at its next boundary, or with the status its
        running decode decides."""
        job.abort_requested = True
        if job.steps and job.steps[-1].read_in_cycle is None:
            record = job.steps[-1]
            if self.read_cut(job, record):
                self.read_done(job, read_error=record.failed_packets > 0, counted=True)
            return
        prefixes = job.prefixes or [self.prefix(job)]
        if job.done:
            decided = job.expected["status"].exact
            if decided in (STATUS_OK, STATUS_UNCORRECTABLE):
                job.expected["status"] = Value(choices={decided, STATUS_ABORTED},
                                               reason="abort raced the decode")
                self.widen(job, prefixes + [self.prefix(job)])
                if self.is_member(job):
                    self.fork_parity(job)
            return
        self.finish(job, STATUS_ABORTED)
        self.widen(job, prefixes + [self.prefix(job)])
        # a job whose first read is not requested yet ends at its start step
        last_step = job.steps[-1].step if job.steps else job.step
        job.expected["final_step"] = Value(choices={job.step, last_step},
                                           reason="aborted between steps")

    def widen(self, job, prefixes):
        """Accept any of the ends of the decodes of the last read in the fields they set."""
        for index, name in enumerate(("decoder", "final_step", "iterations", "syndrome_weight",
                                      "miscorrections")):
            seen = {p[index] for p in prefixes}
            current = job.expected[name]
            if current.exact is not None:
                seen.add(current.exact)
            elif current.choices:
                seen |= set(current.choices)
            job.expected[name] = Value(choices=seen, reason="abort met the decodes of a read")

    def finish(self, job, status, check=None, failed_step=None):
        """Decide the completion record of a job."""
        sub = job.sub
        expected = dict(job=Value(job.id), tag=Value(sub["tag"]), job_class=Value(sub["job_class"]),
                        status=Value(status), miscorrections=Value(job.miscorrections))
        if job.last_decode:
            decoder, step, iterations, weight = job.last_decode
        else:
            decoder, step, iterations, weight = DECODER_NONE, None, 0, 0
        expected["decoder"] = Value(decoder)
        expected["iterations"] = Value(iterations)
        expected["syndrome_weight"] = Value(weight)

        if status == STATUS_REJECTED:
            expected["final_step"] = Value(choices={0, sub["start_step"] & 0x1F},
                                           reason="no step ran")
        elif status == STATUS_READ_ERROR:
            expected["final_step"] = Value(failed_step)
        elif status == STATUS_ABORTED:
            choices = {failed_step if failed_step is not None else job.step}
            if step is not None:
                choices.add(step)
            expected["final_step"] = Value(choices=choices, reason="aborted before a decode")
        elif step is None:
            expected["final_step"] = Value(job.step)
        else:
            expected["final_step"] = Value(step)

        if status == STATUS_OK:
            expected["corr_0to1"] = Value(check.corr_0to1)
            expected["corr_1to0"] = Value(check.corr_1to0)
        else:
            expected["corr_0to1"] = Value(reason="set only for status ok")
            expected["corr_1to0"] = Value(reason="set only for status ok")
        expected["wait_cycles"] = Value()
        expected["exec_cycles"] = Value()
        if self.parity_on:
            counts = (0, 0, 0)
            if self.is_combine(job) and job.reject_reason is None:
                counts = self.parity.accs[job.par_acc].counts()
            for name, value in zip(("par_added", "par_failed", "par_lost"), counts):
                expected[name] = Value(value)
            expected["reserved"] = Value(0)
        job.expected = expected
        job.done = True

    def entered_queue(self, job, seen_status=None):
        """The completion of a job left the table: release its id and bank references. The
        status seen in the record, when given, tells whether an aborted member committed."""
        if job.reject_reason is None:
            self.tables[job.sub["profile"]].refcount[job.binding.profile_bank] -= 1
            self.tables[TABLE_LLR].refcount[job.binding.llr_bank] -= 1
            self.tables[TABLE_RETRY].refcount[job.binding.retry_bank] -= 1
            if self.parity_on and job.par_role != par.ROLE_NONE:
                for model in self.parity_alternatives_only():
                    model.free(job.id, job.par_role, job.par_acc)
                job.par_record = self.parity.free(job.id, job.par_role, job.par_acc)
                if seen_status is not None and seen_status != STATUS_ABORTED:
                    self.keep_parity(lambda undone, _model: job.id not in undone)
        if job.expected["status"].exact == STATUS_UNCORRECTABLE:
            self.count("uncorrectable")
        elif job.expected["status"].choices and STATUS_UNCORRECTABLE in job.expected["status"].choices:
            self.count("uncorrectable", 0, 1)
        self.note_completion_entered()
        self.jobs.pop(job.id, None)
        record = job.steps[-1] if job.steps else None
        if record is not None and record.read_error:
            for request in record.requests:
                if request["sense_idx"] not in record.sensings:
                    self.late_packets[id(request)] = (job, request)

    def late_sensing(self, job, request):
        """A sensing of a soft attempt granted before its failed packet ended at ingest. Its packet
        is outstanding until it ends and changes no read."""
        job.steps[-1].requests.append(request)
        if request["slot"] not in job.slots:
            job.slots.append(request["slot"])
        self.count("sense_reqs")
        if self.jobs.get(job.id) is not job:
            self.late_packets[id(request)] = (job, request)

    def late_packet_done(self, request, read_error=False):
        """A packet that ended after the completion of its job, whose read had failed. Returns
        False for the packet of any other request."""
        if self.late_packets.pop(id(request), None) is None:
            return False
        if read_error:
            self.count("read_errors")
        return True

    def compare(self, job, record):
        """Field names of a completion record that the model does not accept."""
        wrong = []
        for name, _ in self.cpl_type.fields:
            # correction counts are defined for status ok only
            if name in ("corr_0to1", "corr_1to0") and record["status"] != STATUS_OK:
                continue
            if not job.expected[name].accepts(record[name]):
                wrong.append(name)
        return wrong

    # ring
    def ring_address(self, index=None):
        """Entry address of a ring write; writes may run ahead of the tail, one entry each."""
        index = self.ring_issue if index is None else index
        base = (self.regs[REG_RING_BASE_HI] << 32) | self.regs[REG_RING_BASE_LO]
        size = self.regs[REG_RING_SIZE]
        return base + RING_RECORD_BYTES * (index % size)

    def ring_phase(self, index=None):
        index = self.ring_issue if index is None else index
        size = self.regs[REG_RING_SIZE]
        return 1 - ((index // size) & 1)

    def ring_indexes(self):
        """Issue indexes that the next ring write may take. While the ring is stopped a write is
        stale, accepted or offered before the failing response, and goes to the entry after the
        previous write, because an offered write holds its data."""
        if self.ring_stopped:
            return [self.ring_sent]
        return [self.ring_issue]

    def ring_issued(self, index=None):
        index = self.ring_issue if index is None else index
        self.ring_pending.append(self.ring_stopped)
        self.ring_sent = (index + 1) & 0x1FFFF
        if not self.ring_stopped:
            self.ring_issue = self.ring_sent

    def ring_written(self, ok):
        """A ring response. Returns False for a stale one, which changes nothing."""
        stale = self.ring_pending.pop(0) if self.ring_pending else False
        if stale:
            return False
        size = self.regs[REG_RING_SIZE]
        if ok:
            self.ring_tail = (self.ring_tail + 1) & 0x1FFFF
            return True
        self.ring_entry = self.ring_tail % size
        self.set_error(2)
        if self.regs[REG_CTRL] & 1:
            self.ring_stopped = True
            self.ring_pending = [True] * len(self.ring_pending)
            self.ring_issue = self.ring_tail
        return True

    def ring_full(self):
        size = self.regs[REG_RING_SIZE]
        return (self.ring_tail - self.regs[REG_RING_HEAD]) & 0x1FFFF == size


# time accounting

# a read ends at ingest this many cycles after the last beat of its last packet
READ_END_LATENCY = 2


def abort_cycle(pready_cycle):
    """Cycle in which the job table takes an ABORT write. The owner answers in the first access
    cycle, and the access completes in the cycle after the answer."""
    return pready_cycle - 1


def wait_since_read(last_beat, until, slack=1):
    """(low, high) of the cycles from the end of a read to a later cycle of the job table, for a
    job that waited all that time. slack is the one cycle by which two ports may be sampled
    apart."""
    return until - last_beat - READ_END_LATENCY - slack, until - last_beat + slack


# drains and core status

NUM_CORES = 8
DRAIN_BIT = 0x4

# cycles between a register change and the value an APB read returns
REGISTER_SLACK = 2


@dataclass
class CoreDrain:
    """One drain of one core, from the CORE_ENABLE write that cleared its bit."""
    core: int
    start: int
    last_busy: int = None
    busy_now: bool = False
    restored: int = None

    def offline_window(self, latency):
        """Earliest and latest cycle at which the core may go offline; latest None while the
        core holds work."""
        anchor = self.start if self.last_busy is None else max(self.start, self.last_busy)
        if self.busy_now:
            return anchor + 1, None
        return anchor + 1, anchor + latency


class CoreStatusModel:
    """CORE_STATUS and IRQ_STATUS.DRAIN from the enable writes and from what the testbench knows
    of the work each core holds. A draining core reads online and draining while it holds work,
    goes offline at most latency[core] cycles after its last work leaves (or after the drain
    starts, when it held none), and sets DRAIN as it goes offline. Setting the enable bit again
    ends the drain at once."""

    def __init__(self, latency):
        self.latency = list(latency)
        self.reset(0)

    def reset(self, cycle):
        self.enable = 0xFF
        self.enable_changed = cycle
        self.previous_enable = 0xFF
        self.drains = []
        self.active = {}
        self.irq_cleared = cycle

    def enable_written(self, value, cycle):
        value &= 0xFF
        old = self.enable
        for core in range(NUM_CORES):
            bit = 1 << core
            if old & bit and not value & bit:
                drain = CoreDrain(core, cycle)
                self.drains.append(drain)
                self.active[core] = drain
            elif value & bit and not old & bit and core in self.active:
                self.active.pop(core).restored = cycle
        self.previous_enable = old
        self.enable = value
        self.enable_changed = cycle

    def busy(self, core, holding, cycle):
        """The testbench saw core holding work (or not) at this cycle."""
        drain = self.active.get(core)
        if drain is None:
            return
        if holding:
            drain.last_busy = cycle
        drain.busy_now = holding

    def irq_written(self, value, cycle):
        if value & DRAIN_BIT:
            self.irq_cleared = cycle

    def core_bits(self, core, cycle):
        """Possible (online, draining) pairs of one core at a read completing at cycle."""
        bit = 1 << core
        if self.enable & bit:
            pairs = {(1, 0)}
            if cycle - self.enable_changed <= REGISTER_SLACK and not self.previous_enable & bit:
                pairs |= {(1, 1), (0, 0)}
            return pairs
        drain = self.active.get(core)
        if drain is None:
            return {(0, 0)}
        earliest, latest = drain.offline_window(self.latency[core])
        pairs = set()
        if cycle < (latest if latest is not None else cycle + 1) + REGISTER_SLACK:
            pairs.add((1, 1))
        if cycle >= earliest:
            pairs.add((0, 0))
        if cycle - drain.start <= REGISTER_SLACK:
            pairs.add((1, 0))
        return pairs

    def core_status(self, cycle):
        """Expected CORE_STATUS at a read completing at cycle."""
        choices = {0}
        for core in range(NUM_CORES):
            pairs = self.core_bits(core, cycle)
            choices = {value | (online << core) | (draining << (8 + core))
                       for value in choices for online, draining in pairs}
        if len(choices) == 1:
            return Value(choices.pop())
        return Value(choices=choices, reason="a drain may have ended")

    def drain_bit(self, cycle):
        """Possible values of IRQ_STATUS.DRAIN at a read completing at cycle."""
        must = may = False
        for drain in self.drains:
            earliest, latest = drain.offline_window(self.latency[drain.core])
            certain = latest is not None
            if drain.restored is not None:
                if earliest >= drain.restored:
                    continue
                certain = certain and latest < drain.restored
                latest = drain.restored if latest is None else min(latest, drain.restored)
            if certain and earliest > self.irq_cleared + REGISTER_SLACK and \
                    latest + REGISTER_SLACK < cycle:
                must = True
            high = cycle if latest is None else min(latest, cycle)
            if max(earliest, self.irq_cleared - REGISTER_SLACK) <= high:
                may = True
        if must:
            return {1}
        return {0, 1} if may else {0}

    def settled(self, cycle):
        """True when no drain can still change CORE_STATUS."""
        for drain in self.active.values():
            _, latest = drain.offline_window(self.latency[drain.core])
            if latest is None or latest + REGISTER_SLACK >= cycle:
                return False
        return True


def predict_core_status(model, drains, address, cycle):
    """Expected read value of CORE_STATUS or IRQ_STATUS with drains modelled, or None for any
    other register."""
    if address == REG_CORE_STATUS:
        return drains.core_status(cycle)
    if address == REG_IRQ_STATUS:
        base = model.regs[REG_IRQ_STATUS] & ~DRAIN_BIT & 0xF
        values = {base | (bit << 2) for bit in drains.drain_bit(cycle)}
        if model.track.recent_change(model.track.now):
            values |= {value & ~IRQ_TRACK for value in values}
        if len(values) == 1:
            return Value(values.pop())
        return Value(choices=values, reason="a drain may have ended or a shift changed")
    return None


# soft-pool share

SHARE_ONE = 256
# shares above this protect both soft cores where both are protectable
ONE_CORE_SHARE = 128
# the core credit is held within one iteration's worth either way
CORE_LIMIT = 256
# class mask bits of the background classes 1 to 3
BACKGROUND_CLASSES = 0xE
# a background winner whose election key has reached this is placed as if the credit were positive
AGE_LIMIT = 1 << 18


def protectable_cores(word1, enable=(1 << (NUM_HARD + NUM_SOFT)) - 1, draining=0):
    """Soft cores that are enabled, not draining and allowed a background class by their class
    mask in word 1 of the scheduling table; enable and draining hold a bit per core."""
    return {core for core in range(NUM_SOFT)
            if word1 >> (4 * (NUM_HARD + core)) & BACKGROUND_CLASSES and
            enable >> (NUM_HARD + core) & 1 and not draining >> (NUM_HARD + core) & 1}


def protected_limit(share, cores=NUM_SOFT):
    """P, the soft cores whose background context a positive pool credit protects: the count
    the share asks for, within the cores Q that are protectable."""
    return min(cores, NUM_SOFT if share > ONE_CORE_SHARE else 1)


def core_target(share, cores=NUM_SOFT):
    """t, the part of a protected core's own iterations owed to background work; one protected
    core carries the share of both, held at 255 so that a host context beside it keeps a part."""
    if protected_limit(share, cores) == NUM_SOFT:
        return share
    return min(2 * share, SHARE_ONE - 1)


def expected_share(share, cores=NUM_SOFT):
    """e, the delivered share b / N under steady load: s / 256 with both cores protectable, and
    what the one protectable core carries, t / 512, with one."""
    if cores >= NUM_SOFT:
        return share / SHARE_ONE
    return cores * core_target(share, cores) / (NUM_SOFT * SHARE_ONE)


def aged(weight_term, age):
    """Whether a background winner with this weight term, eligible for age cycles, is aged."""
    return weight_term + age >= AGE_LIMIT


def core_catch_up(share, cores=NUM_SOFT):
    """m, the background iterations after a host iteration that bring the core credit to 0 or
    below from its upper limit."""
    return -(-CORE_LIMIT // (SHARE_ONE - core_target(share, cores)))


def core_step(credit, share, host, cores=NUM_SOFT):
    """The core credit after one iteration of its core; a host iteration counts only while the
    core holds a runnable background context, which the caller decides."""
    target = core_target(share, cores)
    credit += target if host else -(SHARE_ONE - target)
    return max(-CORE_LIMIT, min(CORE_LIMIT, credit))


def pool_step(credit, share, window, host, background_waiting):
    limit = SHARE_ONE * window
    if host:
        credit += share if background_waiting else 0
    else:
        credit -= SHARE_ONE - share
    return max(-limit, min(limit, credit))


def protection(protected, candidates, share, pool, cores=NUM_SOFT):
    """Protected cores after one cycle. protected is the set held before, candidates the cores
    that may hold the protection (protectable, with a runnable background context), cores the
    number Q of protectable cores. A core
    keeps it in core order while fewer than P lower cores keep theirs, and free places go to the
    lowest candidates."""
    if pool <= 0:
        return set()
    limit = protected_limit(share, cores)
    kept = set()
    for core in sorted(protected):
        if core in candidates and len(kept) < limit:
            kept.add(core)
    for core in sorted(candidates):
        if len(kept) >= limit:
            break
        kept.add(core)
    return kept


@dataclass
class CoreChoice:
    """What a soft core runs from a preemption point ('host', 'background' or None) and the rule
    that decided it."""
    run: str
    rule: str


def choose(host_ready, background_ready, protected, pool, next_credit):
    """The context a soft core runs from a preemption point. next_credit is D', the core credit
    after the step of the pass that ends there; pool is the pool credit."""
    if not host_ready and not background_ready:
        return CoreChoice(None, "nothing runnable")
    if not background_ready:
        return CoreChoice("host", "no runnable background context")
    if not host_ready:
        return CoreChoice("background", "no host context")
    if not protected:
        return CoreChoice("host", "background context not protected")
    if pool <= 0:
        return CoreChoice("host", "pool credit not positive")
    if next_credit > 0:
        return CoreChoice("background", "core credit positive")
    return CoreChoice("host", "core credit spent")


def host_rank(idle, background, protected, next_credit):
    """Placement rank of a core with a free context for a host winner: 0 idle, 1 a background
    context that yields at its next preemption point, 2 host work only, 3 a protected background
    context whose core credit is still positive."""
    if idle:
        return 0
    if not background:
        return 2
    if protected and next_credit > 0:
        return 3
    return 1
