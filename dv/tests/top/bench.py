import collections
import logging
import os
import random
from dataclasses import dataclass, field

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Lock, RisingEdge, Timer
from cocotb_bus.bus import Bus
from cocotbext.apb import ApbMaster
from cocotbext.axi import AxiRamWrite, AxiStreamSource, AxiWriteBus
from cocotbext.axi.constants import AxiResp
from cocotbext.axi.sparse_memory import SparseMemory

from kyl_model import block
from kyl_model.block import (BEAT_TAG, CPL, LEVEL_UPDATE, SUB, BlockModel, STATUS_NAMES,
                             STATUS_OK, Value)
from kyl_model.nand import SenseSequencer
from kyl_model.track import NUM_GROUPS, to_bits, to_signed

import codes
import kyl_cover

# cycles between progress lines of the log, fewer for slow runs such as those on a netlist
PROGRESS_CYCLES = int(os.environ.get("KYL_PROGRESS_CYCLES", "20000"))

CLOCK_NS = 2.5
BUF_BASE = 0x1_0000_0000
BUF_STRIDE = 0x20000
RING_BASE = 0x2_0000_0000
DATA_ID = 0
RING_ID = 1

# ingest to eligible, and last B to end of output, as slack of the time accounting bounds; the
# output slack is the bound of the interface document (Time accounting) on the end of an output
# after its last write response
ELIGIBLE_SLACK = 16
OUTPUT_SLACK = 33

RESET_LOW_OUTPUTS = ["sub_ready", "cpl_valid", "sreq_valid", "s_axis_tready", "m_axi_awvalid",
                     "m_axi_wvalid", "m_axi_bready", "apb_pready"]
CONTROL_OUTPUTS = RESET_LOW_OUTPUTS + ["apb_pslverr", "irq"]


async def expect_known(bench, cycles, when):
    """Every control output is known at each of the next rising edges."""
    for _ in range(cycles):
        await RisingEdge(bench.dut.clk)
        for name in CONTROL_OUTPUTS:
            value = getattr(bench.dut, name).value
            if not value.is_resolvable:
                bench.error(f"{name} is {value} {when}")


# Where the entry cycle of a record is not known, tracking is judged untimed: the level-update
# port may stay idle this long while a group is dirty, and a TRACK_SHIFT read may show the shift of
# any of its last cycles.
UNTIMED_LEVEL_IDLE_LIMIT = 16
UNTIMED_SHIFT_READ_SLACK = 3
# TRACK_ACC and TRACK_COUNT reads are judged once every sample they may show is settled
WINDOW_READ_DELAY = 5


class BenchError(AssertionError):
    pass


def soft_floor(profile, result):
    """Fewest cycles a soft core can spend on a decode: one block column a cycle for the load, one
    circulant a cycle for each iteration, and the count pass of a decode without a clean
    iteration."""
    counted = getattr(result, "count_pass", not result.success)
    return profile.nb + profile.soft_count * (result.iterations + int(counted))


def soft_pool_present(dut):
    """The build has the soft pool when the job table's soft eligibility is at the top. A netlist
    keeps no inner names, so its run sets KYL_SOFT_POOL instead."""
    if os.environ.get("KYL_SOFT_POOL") == "1":
        return True
    try:
        dut.soft_eligible
    except AttributeError:
        return False
    return True


def port_present(dut, name):
    try:
        getattr(dut, name)
    except AttributeError:
        return False
    return True


def random_pauses(rng, probability):
    while True:
        yield rng.random() < probability


@dataclass
class Page:
    """A stored codeword and what each read of it returns."""
    profile: object
    x: np.ndarray
    user: bytes
    meta: bytes
    reads: dict = field(default_factory=dict)
    rber: dict = field(default_factory=dict)
    seed: int = 0
    cells: object = None
    sensed: dict = field(default_factory=dict)

    def read(self, request, level_shift=0):
        """Reads given by the test stand whatever the shift; cells are sensed at the level shift
        that the sequencer applies."""
        key = (request["offset_idx"], request["sense_idx"])
        if key not in self.reads and self.cells is not None:
            sensed = key + (level_shift,)
            if sensed not in self.sensed:
                self.sensed[sensed] = self.cells.read(request["offset_idx"], request["sense_idx"],
                                                      level_shift=level_shift)
            return self.sensed[sensed]
        if key not in self.reads:
            rate = self.rber.get(request["offset_idx"], self.rber.get("default", 0.0))
            rng = np.random.default_rng((self.seed, request["offset_idx"], request["sense_idx"]))
            self.reads[key] = codes.flip_at_rate(self.x, rate, rng) if rate else self.x.copy()
        return self.reads[key]


@dataclass
class Burst:
    awid: int
    addr: int
    length: int
    size: int
    burst: int
    cache: int
    prot: int
    cycle: int
    beats: list = field(default_factory=list)
    resp: int = None


class Bench:
    def __init__(self, dut, seed=1, *, cpl_ready=0.8, sub_gap=0.3, sreq_ready=0.7,
                 axis_pause=0.1, axi_pause=0.2, latency=(0, 40), channels=16, beat_interval=1,
                 max_cycles=200_000, codec=None, lvl_ready=1.0, track_exact=True):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.nprng = np.random.default_rng(seed)
        self.log = logging.getLogger("cocotb.bench")
        self.codec = codec or codes.Codec()
        self.soft_cores = block.NUM_SOFT if soft_pool_present(dut) else 0
        self.model = BlockModel(self.codec, soft_cores=self.soft_cores)
        kyl_cover.watch_aborts(self.model, block.STEP_SOFT)
        self.cpl_ready_probability = cpl_ready
        self.sub_gap = sub_gap
        self.axi_pause = axi_pause
        self.axis_pause = axis_pause
        self.max_cycles = max_cycles
        self.errors = []
        self.cycle = 0
        self.in_reset = True
        self.pages = {}
        self.next_page = 1
        self.incarnation = collections.Counter()
        self.axi_errors = []
        self.apb_log = []
        self.completions = []
        self.ring_records = []
        self.port_records = []
        self.on_completion = []
        self.on_submit = []
        self.on_request = []
        self.on_cycle = []
        self.seq_by_slot = {}
        self.open_slots = {}
        self.failed_gathering = {}
        self.sreq_idle = 0
        self.apb_commit_cycles = []
        self.cpl_hold = False
        self.cpl_held_cycle = None
        self.port_limit = None
        self.cover = kyl_cover.Recorder()
        self.stalled = {}
        self.strict_times = False
        self.ring_consumer_on = False
        self.cpl_ready_now = False
        self.drops_counted = (0, 0)
        self.sub_queue = collections.deque()
        self.sub_driving = None

        self.seq_model = None
        self.channels = channels
        self.beat_interval = beat_interval
        self.latency = latency
        self.sreq_ready = sreq_ready

        # level-update port and tracking samples
        self.has_levels = port_present(dut, "lvl_valid")
        self.lvl_ready_probability = lvl_ready
        self.lvl_rng = random.Random(seed + 5)
        self.lvl_hold = False
        self.lvl_ready_now = False
        self.lvl_offer = None
        self.lvl_idle = 0
        self.lvl_offer_due = False
        self.apb_setup_cycle = None
        self.level_updates = []
        # the sequencers keep their shifts through a reset of the block
        self.delivered_shift = [0] * NUM_GROUPS
        self.track_exact = track_exact
        self.cpl_offer = None
        self.cpl_stalled = False
        self.deferred = []

    # start-up
    async def start(self):
        dut = self.dut
        dut.rst_n.value = 1
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
        self.check_widths()
        # a falling edge on rst_n before the first clock edge, whatever the start state
        await Timer(CLOCK_NS / 5, unit="ns")
        dut.rst_n.value = 0
        dut.sub_valid.value = 0
        dut.sub_data.value = 0
        dut.cpl_ready.value = 0
        dut.sreq_ready.value = 0
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        if self.has_levels:
            dut.lvl_ready.value = 0

        stream = Bus(dut, "s_axis", {"tdata": "tdata"},
                     optional_signals={"tvalid": "tvalid", "tready": "tready", "tuser": "tuser",
                                       "tdest": "tlast"})
        stream._optional_signals = ["tvalid", "tready", "tuser", "tdest"]
        # tlast rides on the source's tdest lane so that every beat is a frame of its own and the
        # sequencer model can interleave packets beat by beat
        self.source = AxiStreamSource(stream, dut.clk, dut.rst_n, reset_active_level=False)
        self.source.set_pause_generator(random_pauses(random.Random(self.seed + 1), self.axis_pause))
        self.seq_model = SenseSequencer(dut, self.source, np.random.default_rng(self.seed + 2),
                                        data=self.serve_page, channels=self.channels,
                                        ready_probability=self.sreq_ready, latency=self.latency,
                                        beat_interval=self.beat_interval)
        self.seq_model.on_request = self.sense_request
        self.seq_model.on_packet_end = self.packet_end

        self.memory = SparseMemory(2 ** 48)
        self.ram = AxiRamWrite(AxiWriteBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n,
                               reset_active_level=False, mem=self.memory)
        self.ram._write = self.ram_write
        send = self.ram.b_channel.send
        self.error_bursts = collections.deque()

        async def send_response(b):
            if self.error_bursts:
                resp = self.error_bursts.popleft()
                if resp is not None:
                    b.bresp = resp
            await send(b)
        self.ram.b_channel.send = send_response
        self.set_axi_pause(self.axi_pause)

        apb = Bus(dut, "apb", ["psel", "penable", "pwrite", "paddr", "pwdata", "prdata", "pready"],
                  optional_signals=["pstrb", "pprot"])
        # pslverr is left out of the master's bus and checked by the cycle monitor instead
        apb._optional_signals = ["pstrb", "pprot"]
        self.apb = ApbMaster(apb, dut.clk)
        self.apb_lock = Lock()
        self.apb_expect = collections.deque()
        self.apb.log.setLevel(logging.WARNING)
        for name in ("cocotb.s_axis", "cocotb.m_axi", "cocotb.kyl_top.s_axis",
                     "cocotb.kyl_top.m_axi"):
            logging.getLogger(name).setLevel(logging.WARNING)

        cocotb.start_soon(self.cycle_loop())
        await self.reset()

    def set_axi_pause(self, probability):
        rng = random.Random(self.seed + 3)
        self.ram.aw_channel.set_pause_generator(random_pauses(rng, probability))
        self.ram.w_channel.set_pause_generator(random_pauses(rng, probability))
        self.ram.b_channel.set_pause_generator(random_pauses(rng, probability))

    def check_widths(self):
        ports = [("sub_data", SUB), ("cpl_data", CPL), ("sreq_data", block.SENSE_REQ),
                 ("s_axis_tuser", BEAT_TAG)]
        if self.has_levels:
            ports.append(("lvl_data", LEVEL_UPDATE))
        for port, struct in ports:
            width = len(getattr(self.dut, port))
            if width != struct.width:
                self.error(f"{port} is {width} bits, {struct.name} packs {struct.width}")

    async def reset(self, cycles=4, first_submission=None, first_apb=None):
        """Reset asserted away from the clock edge and released just after one. A submission and
        an APB write (address, data) given here are driven in the first cycle after release."""
        dut = self.dut
        self.ring_consumer_on = False
        await self.apb_lock.acquire()
        self.apb_lock.release()
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        self.in_reset = True
        self.sub_queue.clear()
        self.sub_driving = None
        dut.sub_valid.value = 0
        for _ in range(cycles):
            await RisingEdge(dut.clk)
        self.model.reset()
        self.seq_model.reset()
        self.bursts = collections.deque()
        self.w_waiting = collections.deque()
        self.b_waiting = {DATA_ID: collections.deque(), RING_ID: collections.deque()}
        self.seq_by_slot = {}
        self.open_slots = {}
        self.failed_gathering = {}
        self.sreq_idle = 0
        self.error_bursts.clear()
        self.apb_expect.clear()
        self.port_records = []
        self.ring_records = []
        self.ring_aw_cycles = []
        self.ring_responses = []
        self.ring_offset = 0
        self.drops_counted = (0, 0)
        self.lvl_offer = None
        self.lvl_idle = 0
        self.lvl_offer_due = False
        self.apb_setup_cycle = None
        # a reset may drop a transfer that waited for ready, as the protocols allow
        self.stalled = {}
        self.cpl_offer = None
        self.cpl_stalled = False
        self.deferred = []
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        self.in_reset = False
        self.reset_cycle = self.cycle
        if first_submission is not None:
            sub = self.complete_submission(dict(first_submission))
            self.sub_driving = (sub, None)
            dut.sub_data.value = SUB.pack(sub)
            dut.sub_valid.value = 1
        if first_apb is not None:
            self.first_apb = cocotb.start_soon(self.raw_apb_write(*first_apb))

    async def raw_apb_write(self, address, data, after_reset=True):
        """An APB write whose setup phase is the cycle that is current when this is called.
        Returns the completed transfer, which is checked against the model as any other."""
        dut = self.dut
        async with self.apb_lock:
            before = len(self.apb_log)
            self.apb_expect.append(dict(write=True, addr=address, data=data, expect=None,
                                        live_ids=None, strobe=-1))
            dut.apb_paddr.value = address
            dut.apb_pwdata.value = data
            dut.apb_pwrite.value = 1
            dut.apb_pstrb.value = 0xF
            dut.apb_pprot.value = 0
            dut.apb_psel.value = 1
            dut.apb_penable.value = 0
            await RisingEdge(dut.clk)
            dut.apb_penable.value = 1
            for _ in range(6):
                await RisingEdge(dut.clk)
                if len(self.apb_log) > before:
                    break
            dut.apb_psel.value = 0
            dut.apb_penable.value = 0
            dut.apb_pwrite.value = 0
        if len(self.apb_log) == before:
            self.error(f"the APB write at {address:#05x} never completed")
            return None
        if after_reset and self.apb_log[before]["cycle"] - self.reset_cycle > 5:
            self.error(f"the APB write in the first cycle after reset completed "
                       f"{self.apb_log[before]['cycle'] - self.reset_cycle} cycles after release")
        return self.apb_log[before]

    def realign_ring(self):
        """Call with the completion queue empty before the ring starts again after a stop."""
        self.ring_offset = len(self.port_records) - len(self.ring_records)

    # checks
    def error(self, message):
        self.log.error("cycle %d: %s", self.cycle, message)
        self.errors.append(f"cycle {self.cycle}: {message}")
        if len(self.errors) >= 25:
            raise BenchError("too many errors:\n" + "\n".join(self.errors))

    def assert_clean(self):
        for _, judge in self.deferred:
            judge()
        self.deferred = []
        if self.errors:
            raise BenchError(f"{len(self.errors)} errors:\n" + "\n".join(self.errors[:25]))

    # per-cycle sampling and driving
    async def cycle_loop(self):
        dut = self.dut
        clk = dut.clk
        while True:
            await RisingEdge(clk)
            self.cycle += 1
            if self.cycle % PROGRESS_CYCLES == 0:
                self.log.info("cycle %d: %s", self.cycle, self.summary())
            if self.cycle > self.max_cycles:
                self.error(f"watchdog: {self.max_cycles} cycles")
                raise BenchError("\n".join(self.errors))
            if self.in_reset:
                self.check_reset_outputs()
                continue
            try:
                self.sample()
            except BenchError:
                raise
            except Exception as exc:
                self.error(f"testbench fault while sampling: {exc!r}")
                raise
            self.drive()

    def check_reset_outputs(self):
        for name in RESET_LOW_OUTPUTS + (["lvl_valid"] if self.has_levels else []):
            value = getattr(self.dut, name).value
            if not value.is_resolvable or int(value) != 0:
                self.error(f"{name} is {value} during reset")

    def high(self, name):
        value = getattr(self.dut, name).value
        if not value.is_resolvable:
            self.error(f"{name} is {value}")
            return False
        return bool(int(value))

    def word(self, name):
        value = getattr(self.dut, name).value
        if not value.is_resolvable:
            self.error(f"{name} is {value} in a transfer")
            return 0
        return int(value) if len(value) == 1 else value.to_unsigned()

    def check_own_inputs(self):
        """The testbench's own valid/ready inputs hold valid and data while they wait."""
        for name, valid, ready, fields in (
                ("m_axi_b", "m_axi_bvalid", "m_axi_bready", ("m_axi_bid", "m_axi_bresp")),
                ("s_axis", "s_axis_tvalid", "s_axis_tready",
                 ("s_axis_tuser", "s_axis_tlast", "s_axis_tdata")),
                ("sub", "sub_valid", "sub_ready", ("sub_data",))):
            now_valid = self.high(valid)
            waiting = self.stalled.get(name)
            if waiting is not None:
                values = tuple(self.word(f) for f in fields)
                if not now_valid or values != waiting:
                    self.error(f"testbench fault: {name} changed while waiting for ready")
            self.stalled[name] = None
            if now_valid and not self.high(ready):
                self.stalled[name] = tuple(self.word(f) for f in fields)

    def sample(self):
        dut = self.dut
        cycle = self.cycle
        self.model.track.begin(cycle)
        self.check_own_inputs()
        while self.deferred and self.deferred[0][0] <= cycle:
            self.deferred.pop(0)[1]()

        if self.high("apb_psel") and self.high("apb_penable") and self.high("apb_pready"):
            write = self.high("apb_pwrite")
            access = dict(cycle=cycle, addr=self.word("apb_paddr") & 0xFFC, write=write,
                          wdata=self.word("apb_pwdata") if write else 0,
                          rdata=0 if write else self.word("apb_prdata"),
                          slverr=self.high("apb_pslverr"))
            self.apb_log.append(access)
            self.apb_completed(access)
        # the access that completes next started in the last cycle of this kind
        if self.high("apb_psel") and not self.high("apb_penable"):
            self.apb_setup_cycle = cycle

        if self.sub_driving is not None and self.high("sub_ready"):
            sub, callback = self.sub_driving
            self.sub_driving = None
            self.admit(sub, callback)

        cpl_valid = self.high("cpl_valid")
        if cpl_valid and self.cpl_offer is None:
            # a record offered by a queue that never waited since it was last empty entered
            # in the cycle before, with the ring disabled
            exact = not self.cpl_stalled and not self.model.regs[block.REG_CTRL] & 1
            self.cpl_offer = cycle - 1 if exact else None
        if cpl_valid and self.cpl_ready_now:
            self.port_completion(CPL.unpack(self.word("cpl_data")))
            self.cpl_offer = None
        elif cpl_valid:
            self.cpl_stalled = True
        else:
            self.cpl_stalled = False

        if not self.high("sreq_valid"):
            self.sreq_idle = cycle
        if self.high("sreq_valid") and self.seq_model.ready:
            self.seq_model.take_request(self.word("sreq_data"), cycle)

        if self.high("s_axis_tvalid") and self.high("s_axis_tready"):
            self.seq_model.beat_accepted(cycle)

        if self.high("m_axi_awvalid") and self.word("m_axi_awid") == RING_ID:
            self.ring_offer_seen()
        if self.high("m_axi_awvalid") and self.high("m_axi_awready"):
            self.aw_seen(Burst(self.word("m_axi_awid"), self.word("m_axi_awaddr"),
                               self.word("m_axi_awlen"), self.word("m_axi_awsize"),
                               self.word("m_axi_awburst"), self.word("m_axi_awcache"),
                               self.word("m_axi_awprot"), cycle))
        if self.high("m_axi_wvalid") and self.high("m_axi_wready"):
            self.w_seen(self.word("m_axi_wdata"), self.word("m_axi_wstrb"),
                        self.high("m_axi_wlast"), cycle)
        if self.high("m_axi_bvalid") and self.high("m_axi_bready"):
            self.b_seen(self.word("m_axi_bid"), self.word("m_axi_bresp"), cycle)

        if self.has_levels:
            self.level_port(cycle)

        for hook in self.on_cycle:
            hook(cycle)
        self.model.track_end_of_cycle()
        if self.track_exact and self.model.track.free_order:
            entry, written = self.model.track.free_order.pop()
            self.error(f"testbench fault: a tracking register written in cycle {written} meets the "
                       f"sample that entered in cycle {entry}, whose order against it is free")

    def level_port(self, cycle):
        """Every offer on the level-update port against the engine model: the group and shift
        selected in the cycle before it appears, held until taken. A group dirty in a cycle in
        which the port was free is offered from the next cycle."""
        track = self.model.track
        offered = self.high("lvl_valid")
        if self.track_exact and self.lvl_offer_due and not offered:
            self.error(f"no offer on the level-update port, although groups "
                       f"{track.dirty_groups()[:8]} were dirty in cycle {cycle - 1} and the port "
                       f"was free")
        self.level_offer(cycle)
        free = not offered or self.lvl_ready_now
        self.lvl_offer_due = free and bool(track.dirty_groups())

    def level_offer(self, cycle):
        track = self.model.track
        if not self.high("lvl_valid"):
            if self.lvl_offer is not None:
                self.error(f"lvl_valid fell while group {self.lvl_offer[0]} waited for lvl_ready")
                self.lvl_offer = None
            # a change marks its group dirty at the end of a cycle, and the offer appears a
            # cycle later, so only a run of idle cycles with a dirty group counts
            self.lvl_idle = self.lvl_idle + 1 if track.dirty_groups() else 0
            if not self.track_exact and self.lvl_idle == UNTIMED_LEVEL_IDLE_LIMIT:
                self.error(f"level-update port idle for {self.lvl_idle} cycles with groups "
                           f"{track.dirty_groups()[:8]} dirty")
            return
        self.lvl_idle = 0
        update = LEVEL_UPDATE.unpack(self.word("lvl_data"))
        offer = (update["group"], update["shift"])
        if self.lvl_offer is None:
            expected = track.offer_started(*offer)
            if expected is None:
                self.error(f"level update of group {offer[0]} (shift {to_signed(offer[1])}) "
                           f"offered with no group dirty")
            elif expected != (offer[0], to_signed(offer[1])):
                self.error(f"level update of group {offer[0]} shift {to_signed(offer[1])}, "
                           f"expected group {expected[0]} shift {expected[1]}")
            self.lvl_offer = offer
        elif offer != self.lvl_offer:
            self.error(f"level update changed from {self.lvl_offer} to {offer} before lvl_ready")
            self.lvl_offer = offer
        if self.lvl_ready_now:
            shift = to_signed(offer[1])
            self.level_updates.append((offer[0], shift, cycle))
            self.delivered_shift[offer[0]] = shift
            track.offer_taken()
            self.lvl_offer = None

    def drive(self):
        dut = self.dut
        if self.sub_driving is None:
            if self.sub_queue and (self.sub_queue[0][2] or self.rng.random() >= self.sub_gap):
                sub, callback, _ = self.sub_queue.popleft()
                self.sub_driving = (sub, callback)
                dut.sub_data.value = SUB.pack(sub)
                dut.sub_valid.value = 1
            else:
                dut.sub_valid.value = 0
        # port_limit caps the records that the port takes, counted from reset
        limited = self.port_limit is not None and len(self.port_records) >= self.port_limit
        self.cpl_ready_now = not (self.cpl_hold or limited) and \
            self.rng.random() < self.cpl_ready_probability
        if self.cpl_hold or limited or self.ring_held():
            self.cpl_held_cycle = self.cycle
        dut.cpl_ready.value = int(self.cpl_ready_now)
        if self.has_levels:
            self.lvl_ready_now = not self.lvl_hold and \
                self.lvl_rng.random() < self.lvl_ready_probability
            dut.lvl_ready.value = int(self.lvl_ready_now)
        self.seq_model.drive_ready()
        self.seq_model.feed(self.cycle)

    # submissions
    def new_page(self, profile, rber=0.0, user=None, meta=None, payload_crc=None, reads=None,
                 die=None, cells=None):
        """A stored codeword; rber is one rate or a dict of rates by offset index, or cells is a
        threshold-voltage channel that the codeword is programmed into and read from."""
        user = user if user is not None else self.nprng.integers(
            0, 256, profile.user_bytes, dtype=np.uint8).tobytes()
        meta = meta if meta is not None else self.nprng.integers(
            0, 256, profile.meta_bytes, dtype=np.uint8).tobytes()
        x = codes.encode(profile, user, meta, crc=payload_crc)
        rates = rber if isinstance(rber, dict) else {"default": rber}
        key = (self.next_page % 256 if die is None else die, self.next_page)
        self.next_page += 1
        page = Page(profile, x, user, meta, dict(reads or {}), rates,
                    seed=self.seed * 100003 + self.next_page, cells=cells)
        if cells is not None:
            cells.program(x)
        self.pages[key] = page
        return key

    def serve_page(self, request):
        key = (request["die"], request["page"])
        if key not in self.pages:
            raise KeyError(f"sense request for die {key[0]} page {key[1]}, which no test stored")
        return self.pages[key].read(request, self.sensed_shift(request))

    def sensed_shift(self, request):
        """The level shift at which the sequencer senses a request. A transfer-only first read
        was sensed before submission at the shift that the level-update port last delivered for
        the job's group; every other read at the request's own shift."""
        if request["transfer_only"]:
            job = self.model.jobs.get(request["job"])
            group = job.sub.get("track_group", 0) if job is not None else 0
            return self.delivered_shift[group]
        return to_signed(request["level_shift"])

    def buffer_for(self, job_id):
        self.incarnation[job_id] += 1
        half = self.incarnation[job_id] & 1
        offset = self.rng.randrange(0, 4096, 64)
        return BUF_BASE + job_id * BUF_STRIDE + half * (BUF_STRIDE // 2) + offset

    def complete_submission(self, fields):
        page = fields.pop("page", None)
        die, page_number = page if page is not None else (0, 0)
        sub = dict(job_class=0, tag=self.rng.randrange(1 << 16), profile=0, llr_map=0,
                   retry_list=0, deadline=self.rng.randrange(1000, 100000), buf_addr=None,
                   die=die, page=page_number, track_group=0, track_en=0, read_shift=0,
                   start_step=0, iter_budget=10)
        sub.update(fields)
        sub["read_shift"] = to_bits(sub["read_shift"])
        if sub["buf_addr"] is None:
            sub["buf_addr"] = self.buffer_for(sub["job"])
        return sub

    def submit(self, job, page=None, urgent=False, callback=None, **fields):
        """Queue one submission; fields not given take ordinary values."""
        sub = self.complete_submission(dict(fields, job=job, page=page))
        if urgent:
            self.sub_queue.appendleft((sub, callback, True))
        else:
            self.sub_queue.append((sub, callback, False))
        return sub

    def admit(self, sub, callback):
        kind, job = self.model.submit(sub, self.cycle)
        kyl_cover.admitted(self.cover, self.model, block.NUM_JOBS, sub, kind, self.cycle)
        for hook in self.on_submit:
            hook(sub, kind, job)
        if callback is not None:
            callback(kind, job)

    # sense requests and packets
    def sense_request(self, request, bits, faults):
        job = self.late_sensing(request)
        if job is not None:
            self.check_slot(job, request)
            self.model.late_sensing(job, request)
            request["bits"] = bits
            self.cover["sensing granted before a failed packet ended"] += 1
            return
        job = self.model.jobs.get(request["job"])
        if job is None:
            self.error(f"sense request for job {request['job']}, which is not live")
            return
        if job.done:
            self.error(f"sense request for job {job.id} after its completion was decided "
                       f"({STATUS_NAMES.get(job.expected['status'].exact, job.expected['status'])})")
            return
        soft_attempt = job.step == block.STEP_SOFT
        if job.steps and job.steps[-1].read_in_cycle is None and not (
                soft_attempt and job.steps[-1].step == block.STEP_SOFT
                and len(job.steps[-1].requests) < 3):
            self.error(f"job {job.id}: another sense request while its read is outstanding")
        expected = self.model.expected_request(job)
        for name, value in expected.items():
            wrong = request[name] not in value if isinstance(value, set) else request[name] != value
            if wrong:
                self.error(f"job {job.id} step {job.step}: sense request {name} {request[name]}, "
                           f"expected {value}")
        slot = request["slot"]
        if soft_attempt:
            record = job.steps[-1] if job.steps and job.steps[-1].step == block.STEP_SOFT and \
                job.steps[-1].read_in_cycle is None else None
            if record is not None and slot in [r["slot"] for r in record.requests]:
                self.error(f"job {job.id}: two sensings of the soft attempt into slot {slot}")
            self.cover["soft attempt sensing"] += 1
        elif job.slot is not None and slot != job.slot:
            self.error(f"job {job.id}: re-read into slot {slot}, the job holds slot {job.slot}")
        if slot in self.open_slots:
            other = self.open_slots[slot]
            self.error(f"job {job.id}: slot {slot} armed while job {other} has a packet open in it")
        holder = self.slot_holder(slot, job)
        if holder is not None:
            self.error(f"job {job.id}: slot {slot} granted while job {holder.id} (step "
                       f"{holder.step}, {len(holder.steps)} reads) still holds it")
        if slot in self.seq_by_slot and request["seq"] != (self.seq_by_slot[slot] + 1) & 0xF:
            self.error(f"slot {slot}: sequence {request['seq']} follows {self.seq_by_slot[slot]}")
        self.seq_by_slot[slot] = request["seq"]
        self.open_slots[slot] = job.id
        if len(self.open_slots) == block.NUM_SLOTS:
            self.cover["every slot open"] += 1
        record = self.model.request_issued(job, request, self.cycle)
        record.bits = bits
        record.faults = faults
        request["bits"] = bits
        for hook in self.on_request:
            hook(request, job)

    def late_sensing(self, request):
        """The job of a sensing granted to a soft attempt before its failed packet ended at ingest,
        2 cycles after the packet's last beat. Such a grant came no later than the cycle after
        that beat, so its request has been offered since the third cycle after it, in which case
        the port has been valid in every cycle since."""
        entry = self.failed_gathering.get(request["job"])
        if entry is None:
            return None
        job, last_beat = entry
        asked = {r["sense_idx"] for r in job.steps[-1].requests}
        if self.sreq_idle >= last_beat + 3 or request["transfer_only"] or \
                request["offset_idx"] or request["sense_idx"] in asked:
            # the port queues requests in order, so none of the attempt can follow this one
            del self.failed_gathering[request["job"]]
            return None
        return job

    def check_slot(self, job, request):
        slot = request["slot"]
        if slot in self.open_slots:
            self.error(f"job {job.id}: slot {slot} armed while job {self.open_slots[slot]} has a "
                       f"packet open in it")
        if slot in self.seq_by_slot and request["seq"] != (self.seq_by_slot[slot] + 1) & 0xF:
            self.error(f"slot {slot}: sequence {request['seq']} follows {self.seq_by_slot[slot]}")
        self.seq_by_slot[slot] = request["seq"]
        self.open_slots[slot] = job.id

    def slot_holder(self, slot, requester):
        """Another live job that holds the slot. A job keeps its slots until its completion is
        decided, except that the read event of the soft attempt releases the slot of the earlier
        steps before the first of the three sensings is requested."""
        for other in self.model.jobs.values():
            if other is requester or other.done or slot not in other.slots:
                continue
            gathering = other.steps and other.steps[-1].step == block.STEP_SOFT
            if other.step == block.STEP_SOFT and not gathering:
                continue
            return other
        return None

    def packet_end(self, packet, cycle):
        request = packet.request
        self.open_slots.pop(request["slot"], None)
        if self.model.late_packet_done(request, read_error=packet.read_error):
            return
        job = self.model.jobs.get(request["job"])
        if job is None or not job.steps or not any(r is request for r in job.steps[-1].requests):
            self.error(f"packet end for job {request['job']} that the model does not expect")
            return
        record = self.model.packet_done(job, request, request["bits"],
                                        read_error=packet.read_error, cycle=cycle)
        if record is not None and record.read_error and record.step == block.STEP_SOFT and \
                len(record.requests) < 3:
            self.failed_gathering[job.id] = (job, cycle)
        if record is not None:
            self.ladder_cover(job, record)

    def ladder_cover(self, job, record):
        """Name the path that the model took with the data of one read."""
        hard_result = record.decode
        soft_result = record.soft
        if record.read_error or (hard_result is None and soft_result is None):
            return
        if record.step == block.STEP_SOFT:
            self.cover["three-sense " + ("success" if soft_result.success else "failure")] += 1
            if job.done and job.expected["status"].exact == block.STATUS_OK:
                self.cover["soft attempt ok"] += 1
            elif job.done:
                self.cover["soft attempt uncorrectable"] += 1
            return
        if soft_result is None:
            return
        kind = "one-sense " + ("success" if soft_result.success else "failure")
        self.cover[kind] += 1
        if job.done and job.expected["status"].exact == block.STATUS_OK:
            self.cover[f"hard fail, one-sense ok at step {'0' if record.step == 0 else 's'}"] += 1
        elif job.step == block.STEP_SOFT:
            self.cover["one-sense failure to the soft attempt"] += 1
        else:
            self.cover["one-sense failure to a re-read"] += 1

    # AXI write channels
    async def ram_write(self, address, data):
        self.memory.write(address, data)

    def error_response(self, start, end, resp=AxiResp.SLVERR, count=1, skip=0):
        """The next count bursts that write into [start, end) get an error response, after skip
        bursts into it that pass, such as the earlier outputs of one job."""
        self.axi_errors.append((start, end, resp, [count], [skip]))

    def aw_seen(self, burst):
        for rule in block.burst_violations(burst.awid, burst.addr, burst.length, burst.size,
                                           burst.burst, burst.cache, burst.prot):
            self.error(f"AW at {burst.addr:#x}: {rule}")
        if burst.awid not in (DATA_ID, RING_ID):
            burst.awid = DATA_ID
        # the RAM model's response decision for this burst, in AW order
        self.error_bursts.append(self.burst_error_decision(burst))
        self.bursts.append(burst)
        if burst.awid == RING_ID:
            self.ring_aw_cycles.append(burst.cycle)
            in_flight = sum(b.awid == RING_ID for b in self.bursts) + len(self.b_waiting[RING_ID])
            if in_flight > block.RING_IN_FLIGHT:
                self.error(f"{in_flight} ring writes wait for their responses, at most "
                           f"{block.RING_IN_FLIGHT} may")
        while self.w_waiting and burst in self.bursts:
            self.w_seen(*self.w_waiting.popleft())

    def ring_offer_seen(self):
        """A ring write on AW while four earlier ones wait for their responses was taken by the
        write master at the in-flight limit, where the interface document has it not offered.
        Called before this cycle's AW and B transfers are counted, so a response in this cycle
        still counts as in flight."""
        in_flight = sum(b.awid == RING_ID for b in self.bursts) + len(self.b_waiting[RING_ID])
        if in_flight >= block.RING_IN_FLIGHT:
            self.error(f"ring write offered on AW while {in_flight} ring writes wait for their "
                       f"responses")

    def burst_error_decision(self, burst):
        end = burst.addr + 64 * (burst.length + 1)
        for entry in self.axi_errors:
            low, high, resp, remaining, passing = entry
            if burst.addr < high and low < end and passing[0] > 0:
                passing[0] -= 1
            elif burst.addr < high and low < end and remaining[0] > 0:
                remaining[0] -= 1
                return resp
        return None

    def w_seen(self, data, strobe, last, cycle):
        target = next((b for b in self.bursts if len(b.beats) < b.length + 1), None)
        if target is None:
            self.w_waiting.append((data, strobe, last, cycle))
            return
        target.beats.append((data, strobe, cycle))
        if last != (len(target.beats) == target.length + 1):
            self.error(f"burst at {target.addr:#x}: wlast {int(last)} on beat {len(target.beats)} "
                       f"of {target.length + 1}")
        if len(target.beats) == target.length + 1:
            self.bursts.remove(target)
            self.b_waiting[target.awid].append(target)
            if target.awid == DATA_ID:
                self.data_burst(target)
            else:
                self.ring_burst(target)

    def b_seen(self, bid, resp, cycle):
        queue = self.b_waiting.get(bid)
        if not queue:
            self.error(f"B response id {bid} with no burst waiting")
            return
        burst = queue.popleft()
        burst.resp = resp
        if bid == DATA_ID:
            job = self.job_of(burst.addr)
            output = getattr(burst, "output", None)
            if job is None or output is None:
                return
            output.last_b_cycle = cycle
            if resp != 0:
                if burst.addr != job.buf_addr:
                    self.cover["write error after the first burst"] += 1
                self.model.dma_error(job, output)
        else:
            self.ring_responses.append((cycle, resp, self.model.ring_written(resp == 0)))

    def job_of(self, address):
        job_id = (address - BUF_BASE) // BUF_STRIDE
        job = self.model.jobs.get(job_id) if 0 <= job_id < 128 else None
        if job is None or not job.buf_addr <= address < job.buf_addr + BUF_STRIDE // 2:
            self.error(f"data write at {address:#x}, in no live job's buffer")
            return None
        return job

    def data_burst(self, burst):
        """Data of the job's oldest output whose writes are not all seen; the outputs of a job are
        written one after the other, because a soft decode of a read waits for the out-done of its
        hard decode."""
        job = self.job_of(burst.addr)
        if job is None:
            return
        record = next((o for o in job.outputs if len(o.writes_seen) < len(o.beats)), None)
        if record is None:
            self.error(f"job {job.id}: data write at {burst.addr:#x} with no zero-syndrome decode "
                       f"in the model")
            return
        burst.output = record
        self.cover[f"output of a {'soft' if record.decoder == block.DECODER_SOFT else 'hard'} "
                   f"decode"] += 1
        if record.first_aw_cycle is None:
            record.first_aw_cycle = burst.cycle
        end = burst.addr + 64 * (burst.length + 1)
        if burst.length == 15:
            self.cover["data burst of 16 beats"] += 1
        if end & 0xFFF == 0 and end < job.buf_addr + 64 * len(record.beats):
            self.cover["data burst ended at a 4 KB boundary"] += 1
        for k, (data, strobe, _) in enumerate(burst.beats):
            address = burst.addr + 64 * k
            if address not in record.beats:
                self.error(f"job {job.id}: data beat at {address:#x} outside its "
                           f"{len(record.beats)}-beat output at {job.buf_addr:#x}")
                continue
            if address in record.writes_seen:
                self.error(f"job {job.id}: beat at {address:#x} written twice by one decode of "
                           f"step {record.step}")
            record.writes_seen[address] = (data, strobe)
            want_data, want_strobe = record.beats[address]
            if strobe != want_strobe:
                self.error(f"job {job.id}: beat at {address:#x} strobe {strobe:#x}, "
                           f"expected {want_strobe:#x}")
            mask = 0
            for lane in range(64):
                if want_strobe >> lane & 1:
                    mask |= 0xFF << (8 * lane)
            if (data ^ want_data) & mask:
                self.error(f"job {job.id}: beat at {address:#x} data differs from the model's "
                           f"decision in {bin((data ^ want_data) & mask).count('1')} bits")

    def ring_burst(self, burst):
        data, strobe, _ = burst.beats[0]
        if strobe != (1 << 64) - 1:
            self.error(f"ring write strobe {strobe:#x}")
        raw = data.to_bytes(64, "little")
        indexes = self.model.ring_indexes()
        issue = next((i for i in indexes if self.model.ring_address(i) == burst.addr), None)
        if issue is None:
            self.error(f"ring write at {burst.addr:#x}, expected "
                       f"{self.model.ring_address(indexes[0]):#x}")
            issue = indexes[0]
        cpl_word = int.from_bytes(raw[:20], "little")
        phase = self.model.ring_phase(issue)
        self.cover[f"ring record with phase {phase}"] += 1
        expected_raw = block.ring_record(cpl_word, phase)
        self.model.ring_issued(issue)
        if raw != expected_raw:
            self.error(f"ring record at {burst.addr:#x}: padding or phase differs "
                       f"(byte 63 {raw[63]:#x}, expected {expected_raw[63]:#x})")
        if cpl_word >> CPL.width:
            self.error("ring record has bits set above the 154-bit record")
        record = CPL.unpack(cpl_word & ((1 << CPL.width) - 1))
        self.ring_records.append(record)
        index = len(self.ring_records) - 1 + self.ring_offset
        if index < len(self.port_records):
            if self.port_records[index] != record:
                self.error(f"ring entry {index} holds job {record['job']}, the port showed job "
                           f"{self.port_records[index]['job']} in that place")
        else:
            self.completion_seen(record, "ring")

    # completions
    def port_completion(self, record):
        self.port_records.append(record)
        index = len(self.port_records) - 1 - self.ring_offset
        if 0 <= index < len(self.ring_records):
            if self.ring_records[index] != record:
                self.error(f"port completion {index} is job {record['job']}, the ring holds job "
                           f"{self.ring_records[index]['job']} there")
            return
        self.completion_seen(record, "port")

    def completion_seen(self, record, where):
        job = self.model.jobs.get(record["job"])
        if job is None:
            self.error(f"completion ({where}) for job {record['job']}, which is not live")
            return
        if not job.done:
            self.error(f"job {job.id} completed ({where}) with status "
                       f"{STATUS_NAMES.get(record['status'], record['status'])} before the model "
                       f"decided its outcome (step {job.step})")
            self.model.jobs.pop(job.id)
            return
        job.completion = record
        job.complete_cycle = self.cycle
        self.cover["status " + STATUS_NAMES.get(record["status"], "?")] += 1
        job.sub["completed"] = True
        wrong = self.model.compare(job, record)
        if wrong:
            details = ", ".join(f"{n} {record[n]} (expected {job.expected[n]})" for n in wrong)
            self.error(f"job {job.id} completion: {details}")
        if not wrong:
            kyl_cover.completion(self.cover, job, block.STEP_SOFT, set(self.apb_commit_cycles))
        if record["status"] == STATUS_OK:
            self.check_buffer(job)
        self.check_times(job, record)
        self.track_sample(job, record, where)
        self.model.entered_queue(job)
        if job.slots:
            for slot, owner in list(self.open_slots.items()):
                if owner == job.id and record["status"] != block.STATUS_READ_ERROR:
                    self.error(f"job {job.id} completed while its packet into slot {slot} is open")
        self.completions.append((self.cycle, job))
        for hook in self.on_completion:
            hook(job, record)

    def track_sample(self, job, record, where):
        if not self.model.is_track_sample(job, record):
            return
        entry = self.cpl_offer if where == "port" else None
        if entry is None:
            entry = self.cycle - 1
            if self.track_exact:
                self.error(f"job {job.id}: tracking sample whose entry into the completion queue "
                           f"is not known; exact tracking checks need cpl_ready high and the "
                           f"ring disabled")
        sample = self.model.track_completion(job, record, entry)
        job.track_sample = sample

    def check_buffer(self, job):
        record = job.outputs[-1] if job.outputs else None
        if record is None:
            return
        missing = [a for a in record.beats if a not in record.writes_seen]
        if missing:
            self.error(f"job {job.id}: status ok with {len(missing)} of {len(record.beats)} data "
                       f"beats never written")
            return
        if record.beats and (record.last_b_cycle is None or record.last_b_cycle > self.cycle):
            self.error(f"job {job.id}: status ok before every data write had its response")
        nbytes = job.profile.user_bytes + job.profile.meta_bytes
        stored = self.memory.read(job.buf_addr, nbytes)
        if stored != record.check.data:
            self.error(f"job {job.id}: host buffer differs from the decoded user data and metadata")

    def check_times(self, job, record):
        """Wait and execution totals against the testbench's events.

        Execution is at least the decode floor of every decode and the output span of every
        output. Both totals together fit between the end of each read and the end of the work on
        its data (the next request, the completion, or the last write response of its final
        output). With strict_times the totals must also cover each successful step up to
        ELIGIBLE_SLACK cycles after its last beat, a number that the interface document does not
        give."""
        wait, execute = record["wait_cycles"], record["exec_cycles"]
        steps = [s for s in job.steps if s.read_in_cycle is not None and not s.read_error]
        if job.expected["status"].choices is not None or job.abort_requested:
            return
        if not steps:
            if wait or execute:
                self.error(f"job {job.id}: wait {wait} exec {execute} without a decoded read")
            return
        low, high, exec_low = self.time_bounds(job, steps)
        total = wait + execute
        if total > high or execute < exec_low:
            self.error(f"job {job.id}: wait {wait} + exec {execute} = {total}, the testbench's "
                       f"events allow at most {high}, with exec at least {exec_low}")
        elif self.strict_times and total < low:
            self.error(f"job {job.id}: wait {wait} + exec {execute} = {total} leaves "
                       f"{high - OUTPUT_SLACK - total} cycles after its reads uncounted, more than "
                       f"{ELIGIBLE_SLACK}")
        if any(s.soft is not None for s in steps):
            self.cover["time bounds of a soft completion"] += 1
        if self.strict_times and low <= total <= high:
            self.cover["time totals within the strict bounds"] += 1

    def time_bounds(self, job, steps):
        """(low, high, exec_low) of wait plus execution, from the testbench's event times."""
        profile = job.profile
        words = profile.hard_words
        beats = block.beats_of(profile.n)
        low = high = exec_low = 0
        for step in steps:
            floor = 0
            result = step.decode
            if result is not None:
                sweeps = max(0, result.sweeps - 1) if result.success else profile.sweep_limit
                # the syndrome is built while the codeword loads
                floor += max(beats + 1, words + 7) + words * sweeps
            if step.soft is not None:
                floor += soft_floor(profile, step.soft)
            exec_low += floor
            for output in step.outputs:
                if output.last_b_cycle is not None:
                    exec_low += output.last_b_cycle - output.first_aw_cycle
            final = step.outputs[-1] if step.outputs else None
            if final is not None and final is job.outputs[-1] and \
                    job.expected["status"].exact == STATUS_OK and final.last_b_cycle is not None:
                # The output ends within OUTPUT_SLACK of its last response while the completion
                # path has room. Once the testbench has held the port or left the ring full during
                # the step, out_done may wait for completion-queue room, and that wait counts as
                # execution up to the job's completion (interface document, Time accounting).
                end = final.last_b_cycle + OUTPUT_SLACK
                if self.cpl_held_cycle is not None and self.cpl_held_cycle >= step.read_in_cycle:
                    end = max(end, job.complete_cycle)
                low += final.last_b_cycle - step.read_in_cycle - ELIGIBLE_SLACK
                high += end - step.read_in_cycle
            else:
                later = job.steps[job.steps.index(step) + 1:]
                end = later[0].request_cycle if later else job.complete_cycle
                low += floor
                high += end - step.read_in_cycle
        return low, high, exec_low

    # APB
    async def write(self, address, data, expect=None, live_ids=None, strobe=-1):
        """APB write checked against the model at the cycle it completes; expect is 'refused',
        'accepted' or 'either' where the model cannot tell."""
        return await self.apb_access(dict(write=True, addr=address, data=data & 0xFFFFFFFF,
                                          expect=expect, live_ids=live_ids, strobe=strobe))

    async def read(self, address, expect=None, check=True):
        access = await self.apb_access(dict(write=False, addr=address, expect=expect,
                                            check=check))
        if access is not None and address in (block.REG_TRACK_ACC, block.REG_TRACK_COUNT):
            await self.cycles(WINDOW_READ_DELAY + 1)
        return None if access is None else access["rdata"]

    async def apb_access(self, request):
        async with self.apb_lock:
            before = len(self.apb_log)
            self.apb_expect.append(request)
            if request["write"]:
                await self.apb.write(request["addr"], request["data"], strb=request["strobe"])
            else:
                await self.apb.read(request["addr"])
            for _ in range(8):
                if len(self.apb_log) > before:
                    return self.apb_log[before]
                await RisingEdge(self.dut.clk)
        self.error(f"APB access at {request['addr']:#05x}: no completed transfer seen")
        return None

    def apb_completed(self, access):
        """Check one completed APB transfer against the model, in order with the other events of
        its cycle."""
        if not self.apb_expect:
            self.error(f"APB transfer at {access['addr']:#05x} that the testbench did not start")
            return
        request = self.apb_expect.popleft()
        address = request["addr"]
        if access["addr"] != address & 0xFFC or access["write"] != request["write"]:
            self.error(f"APB transfer {access} does not match the request {request}")
            return
        if request["write"]:
            reason = self.model.write_refusal(address, request["data"], request["live_ids"])
            kyl_cover.apb_write(self.cover, address, request["data"], reason, access["slverr"],
                                block)
            expect = request["expect"] or ("refused" if reason else "accepted")
            if expect == "refused" and not access["slverr"]:
                self.error(f"APB write {address:#05x} = {request['data']:#x} accepted, expected "
                           f"refusal ({reason})")
            if expect == "accepted" and access["slverr"]:
                self.error(f"APB write {address:#05x} = {request['data']:#x} refused")
            if not access["slverr"]:
                self.model.apply_write(address, request["data"])
                if address == block.REG_COMMIT:
                    self.apb_commit_cycles.append(access["cycle"])
            return
        if address in block.TRACK_WINDOW_REGISTERS and request["expect"] is None:
            self.track_window_read(access, request["check"])
            return
        value, reason = self.model.reg_read(address, seen=access["rdata"])
        expect = request["expect"]
        if expect is not None:
            value = expect if isinstance(expect, Value) else Value(expect)
        if bool(reason) != access["slverr"]:
            self.error(f"APB read {address:#05x}: pslverr {int(access['slverr'])}, expected "
                       f"{int(bool(reason))}")
        if request["check"] and not reason and not value.accepts(access["rdata"]):
            name = block.REGISTERS[address][0]
            self.error(f"{name} reads {access['rdata']:#x}, expected {value!r}")
        elif not reason:
            kyl_cover.apb_read(self.cover, self.model, address, access["rdata"], block)

    def track_window_read(self, access, check):
        """TRACK_SHIFT shows the shift of the first cycle of its access. TRACK_ACC and
        TRACK_COUNT may or may not show the samples of the records that entered up to 4 cycles
        before the read completed, so they are judged once those samples are settled."""
        if access["slverr"]:
            self.error(f"APB read {access['addr']:#05x}: pslverr 1, expected 0")
            return
        track = self.model.track
        group = self.model.regs[block.REG_TRACK_GROUP]
        address = access["addr"]
        cycle = access["cycle"]
        if address == block.REG_TRACK_SHIFT and self.track_exact:
            setup = self.apb_setup_cycle
            if setup is None or setup >= cycle:
                self.error(f"TRACK_SHIFT read completed in cycle {cycle} with no setup phase "
                           f"seen before it")
                return
            shift = track.held(group, setup)[0]
            if check and access["rdata"] != to_bits(shift):
                self.error(f"TRACK_SHIFT of group {group} reads {to_signed(access['rdata'])}, "
                           f"the group held {shift} in cycle {setup}, the first of the access")
            return
        if address == block.REG_TRACK_SHIFT:
            allowed = {to_bits(track.held(group, c)[0])
                       for c in range(cycle - UNTIMED_SHIFT_READ_SLACK, cycle + 1)}
            if check and access["rdata"] not in allowed:
                self.error(f"TRACK_SHIFT of group {group} reads {to_signed(access['rdata'])}, "
                           f"expected {sorted(to_signed(v) for v in allowed)}")
            return

        def judge():
            states = [track.held(group, c)[1] for c in range(cycle, cycle + WINDOW_READ_DELAY)]
            if address == block.REG_TRACK_ACC:
                allowed = {a | b << 16 for a, b, _ in states}
            else:
                allowed = {count for _, _, count in states}
            if check and access["rdata"] not in allowed:
                self.error(f"{block.REGISTERS[address][0]} of group {group} reads "
                           f"{access['rdata']:#x}, expected one of "
                           f"{', '.join(hex(v) for v in sorted(allowed))}")
        self.deferred.append((cycle + WINDOW_READ_DELAY, judge))

    async def read_track_window(self, group):
        """TRACK_GROUP set to the group, then its shift, accumulators and count read and judged.
        Returns (shift, a, b, count) as read."""
        await self.write(block.REG_TRACK_GROUP, group)
        shift = await self.read(block.REG_TRACK_SHIFT)
        acc = await self.read(block.REG_TRACK_ACC)
        count = await self.read(block.REG_TRACK_COUNT)
        if None in (shift, acc, count):
            return None
        return to_signed(shift), acc & 0xFFFF, acc >> 16, count

    # tables
    async def write_table(self, table_id, bank, words):
        index = None
        data = [None, None]
        for position, word in words:
            if position != index:
                await self.write(block.REG_TBL_ADDR, (table_id << 16) | (bank << 12) | position)
            low, middle = word & 0xFFFFFFFF, (word >> 32) & 0xFFFFFFFF
            if data[0] != low or self.model.regs[block.REG_TBL_DATA0] != low:
                await self.write(block.REG_TBL_DATA0, low)
            if data[1] != middle or self.model.regs[block.REG_TBL_DATA1] != middle:
                await self.write(block.REG_TBL_DATA1, middle)
            data = [low, middle]
            await self.write(block.REG_TBL_DATA2, word >> 64)
            index = position + 1

    async def wait_bank_free(self, table_id, bank, limit=100_000):
        await self.wait_for(lambda: self.model.refcount_of(table_id, bank) == 0, limit,
                            f"table {table_id} bank {bank} to lose its references")

    async def load_profile(self, index, profile, commit=True):
        table = self.model.tables[index]
        bank = 1 - table.current
        await self.wait_bank_free(index, bank)
        await self.write_table(index, bank, profile.table_words())
        if commit:
            await self.write(block.REG_COMMIT, index)

    async def load_retry(self, lists, commit=True):
        """lists maps a retry list index to its offsets; the other lists are empty."""
        table = self.model.tables[block.TABLE_RETRY]
        bank = 1 - table.current
        await self.wait_bank_free(block.TABLE_RETRY, bank)
        words = []
        for index in range(8):
            first, second = block.retry_words(lists.get(index, []))
            words += [(2 * index, first), (2 * index + 1, second)]
        await self.write_table(block.TABLE_RETRY, bank, words)
        if commit:
            await self.write(block.REG_COMMIT, block.TABLE_RETRY)

    async def load_llr(self, maps=None, commit=True):
        table = self.model.tables[block.TABLE_LLR]
        bank = 1 - table.current
        await self.wait_bank_free(block.TABLE_LLR, bank)
        maps = maps or {m: ([7, -7], [7, 5, 3, 1, -1, -3, -5, -7]) for m in range(8)}
        words = [(m, block.llr_map_word(*maps[m])) for m in sorted(maps)]
        await self.write_table(block.TABLE_LLR, bank, words)
        if commit:
            await self.write(block.REG_COMMIT, block.TABLE_LLR)

    async def load_sched(self, word0, word1, commit=True):
        bank = 1 - self.model.tables[block.TABLE_SCHED].current
        await self.write_table(block.TABLE_SCHED, bank, [(0, word0), (1, word1)])
        if commit:
            await self.write(block.REG_COMMIT, block.TABLE_SCHED)

    async def setup(self, profiles, retry=None, epoch=None, ring=False, ring_size=64):
        """Load the given profiles (index to Profile), retry lists and LLR maps, set the epoch."""
        await self.write(block.REG_EPOCH, epoch if epoch is not None else self.rng.randrange(256))
        for index, profile in profiles.items():
            await self.load_profile(index, profile)
        await self.load_retry(retry or {})
        await self.load_llr()
        if ring:
            await self.enable_ring(ring_size)

    def ring_held(self):
        """The ring is on and its entries, written or in flight, fill it."""
        model = self.model
        if not model.regs[block.REG_CTRL] & 1 or not model.regs[block.REG_RING_SIZE]:
            return False
        head = model.regs[block.REG_RING_HEAD]
        used = (model.ring_tail + len(model.ring_pending) - head) & 0x1FFFF
        return used >= model.regs[block.REG_RING_SIZE]

    async def enable_ring(self, size, base=RING_BASE, consume=True):
        await self.write(block.REG_RING_BASE_LO, base & 0xFFFFFFFF)
        await self.write(block.REG_RING_BASE_HI, base >> 32)
        await self.write(block.REG_RING_SIZE, size)
        await self.write(block.REG_CTRL, 1)
        if consume and not self.ring_consumer_on:
            self.ring_consumer_on = True
            cocotb.start_soon(self.consume_ring())

    async def consume_ring(self, period=64):
        """Firmware taking ring entries: RING_HEAD follows the tail now and then."""
        while self.ring_consumer_on:
            await self.cycles(period)
            if self.ring_consumer_on and self.model.regs[block.REG_CTRL] & 1 and \
                    self.model.regs[block.REG_RING_HEAD] != self.model.ring_tail:
                await self.write(block.REG_RING_HEAD, self.model.ring_tail)

    # waiting
    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def wait_for(self, condition, limit, what):
        start = self.cycle
        while not condition():
            if self.cycle - start > limit:
                self.error(f"waited {limit} cycles for {what}")
                raise BenchError("\n".join(self.errors))
            await RisingEdge(self.dut.clk)

    def free_ids(self):
        """Ids neither live nor waiting to be submitted."""
        taken = set(self.model.jobs) | {s[0]["job"] for s in self.sub_queue}
        if self.sub_driving is not None:
            taken.add(self.sub_driving[0]["job"])
        return [j for j in range(block.NUM_JOBS) if j not in taken]

    async def wait_subs(self, subs, limit=50_000):
        """Wait for the completion of the jobs of these submissions."""
        await self.wait_for(lambda: all(s.get("completed") for s in subs), limit,
                            f"jobs {[s['job'] for s in subs if not s.get('completed')]} to "
                            f"complete")

    def report_throughput(self, profile, count, start, file_name, target, condition="",
                          details=""):
        """User bytes per cycle of the ok completions, between the first and last of them and
        from start. The summary goes to the log and to file_name in the test's folder, and a
        figure below target fails the test."""
        done = [(cycle, job) for cycle, job in self.completions if job.completion]
        ok = [cycle for cycle, job in done if job.completion["status"] == STATUS_OK]
        user = profile.user_bytes
        overall = user * len(ok) / (done[-1][0] - start)
        steady = user * (len(ok) - 1) / (ok[-1] - ok[0]) if len(ok) > 1 else 0.0
        sweeps = [job.completion["iterations"] for _, job in done]
        summary = (f"{count} production codewords at RBER 1e-3{condition}: {len(ok)} ok, "
                   f"{details}mean sweeps {sum(sweeps) / len(sweeps):.2f}, {steady:.1f} user "
                   f"bytes per cycle between the first and last completion, {overall:.1f} from "
                   f"the first submission")
        self.log.info(summary)
        folder = os.environ.get("KYL_TEST_DIR")
        if folder:
            with open(os.path.join(folder, file_name), "w") as handle:
                handle.write(summary + "\n")
        if steady < target:
            self.error(f"throughput {steady:.1f} user bytes per cycle{condition}, the target is "
                       f"{target}")

    async def drain(self, limit=100_000, settle=300):
        """Wait for every admitted job to complete, then check that nothing else moves."""
        await self.wait_for(lambda: not self.sub_queue and self.sub_driving is None,
                            limit, "submissions to be taken")
        await self.wait_for(lambda: not self.model.jobs, limit,
                            f"{len(self.model.jobs)} jobs to complete "
                            f"({sorted(self.model.jobs)[:8]})")
        await self.wait_for(lambda: self.seq_model.idle() and not self.bursts
                            and not any(self.b_waiting.values()), limit,
                            "ingest and write traffic to end")
        seen = len(self.completions)
        requests = len(self.seq_model.requests)
        await self.cycles(settle)
        if len(self.completions) != seen:
            self.error("completions arrived after every job had completed")
        if len(self.seq_model.requests) != requests:
            self.error("sense requests arrived after every job had completed")

    async def check_counters(self):
        low, high = self.seq_model.drops_low, self.seq_model.drops_high
        counter = self.model.counters["tag_drops"]
        counter[0] += low - self.drops_counted[0]
        counter[1] += high - self.drops_counted[1]
        self.drops_counted = (low, high)
        for address in sorted(block.COUNTERS):
            await self.read(address)
        for address in sorted(block.TRACK_COUNTERS):
            await self.read(address)

    async def check_irq(self):
        await self.read(block.REG_IRQ_STATUS)
        await self.cycles(2)
        if self.high("irq") != self.model.irq_level():
            self.error(f"irq is {int(self.high('irq'))}, IRQ_STATUS & IRQ_ENABLE gives "
                       f"{int(self.model.irq_level())}")

    async def check_quiet_registers(self):
        await self.read(block.REG_SLOT_STATUS)
        await self.read(block.REG_BANK_STATUS)
        for table_id in range(6):
            for bank in (0, 1):
                await self.write(block.REG_TBL_ADDR, (table_id << 16) | (bank << 12))
                await self.read(block.REG_REFCOUNT)

    def summary(self):
        statuses = collections.Counter(STATUS_NAMES.get(job.completion["status"], "?")
                                       for _, job in self.completions if job.completion)
        return (f"{len(self.completions)} completions ({dict(statuses)}), "
                f"{len(self.seq_model.requests)} sense requests, cycle {self.cycle}")

    def expect_cover(self, *points):
        """Fail when the stimulus did not reach these cover points."""
        for point in points:
            if not self.cover[point]:
                self.error(f"cover point not reached: {point}")

    async def levels_settled(self, limit=5_000):
        """Wait for the engine's pipeline to empty and every dirty group to be sent."""
        if not self.has_levels:
            return
        track = self.model.track
        await self.wait_for(lambda: not track.in_flight() and self.lvl_offer is None and
                            not track.dirty_groups(), limit,
                            "the level-update port to send every dirty group")

    async def finish(self, counters=True):
        await self.drain()
        await self.levels_settled()
        self.log.info("finish: %s", self.summary())
        if counters:
            await self.check_counters()
            await self.check_quiet_registers()
        self.assert_clean()
