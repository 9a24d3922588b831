from collections import deque

import cocotb
import numpy as np
from cocotb.triggers import Event, FallingEdge, ReadOnly, RisingEdge

from kyl_bench import (BEAT_BITS, LLR_BITS, LLR_MAP, PROF_HDR, PROF_HDR0, SB_REQ, SOFT_LAUNCH,
                       SOFT_LOAD, SOFT_RETURN, UnitBench, join_lanes, split_lanes, words_to_bits)
from kyl_model.block import llr_map_word

SLOT_WORDS = 76
SLOTS = 64
LANES = 256
SOFT_CORES = 2
CONTEXTS = 2
# read data comes back in read order, at least this many cycles after the request is accepted
READ_LATENCY = 3
# most cycles a read may wait for its bank in the model of the sense buffer
READ_WAIT_MAX = 3

Z_SELECT = {64: 0, 128: 1, 256: 2}

INPUTS = ["launch_valid", "launch", "return_ready", "cancel_req_valid", "cancel_req_core",
          "cancel_req_ctx", "prof_hdr", "llr_map", "sb_req_ready", "sb_rsp_valid",
          "sb_rsp_data", "load_ready"]
VALID_OUTPUTS = ["launch_ready", "return_valid", "sb_req_valid", "load_valid", "cancel_valid"]
PORT_STRUCTS = {"launch": SOFT_LAUNCH, "return_data": SOFT_RETURN, "sb_req": SB_REQ,
                "load_desc": SOFT_LOAD}

# profile store contents, (z, nb) per profile and bank
CODES = {
    (0, 0): (256, 152),
    (0, 1): (256, 151),
    (1, 0): (128, 152),
    (1, 1): (128, 37),
    (2, 0): (64, 152),
    (2, 1): (64, 45),
    (3, 0): (64, 40),
    (3, 1): (64, 160),
}


def header_word(z, nb):
    """kyl_prof_hdr_t with hdr1 zero and one block row."""
    return PROF_HDR0.pack(nb=nb, mb=1, z_sel=Z_SELECT[z])


def words_of(z, nb):
    return -(-z * nb // BEAT_BITS)


def expected_columns(memory, slots, three_sense, z, nb, one_sense, three_map):
    """Channel LLRs of every block column, written from the rules of the LLR maps.

    Bit i of the codeword is bit i mod 512 of word i / 512 of the slot, lane i mod Z of block
    column i / Z. One sensing maps bit b to one_sense[b], three map b0 + 2 b1 + 4 b2.
    """
    reads = []
    for sense in range(3 if three_sense else 1):
        bits = words_to_bits(memory[slots[sense]])
        reads.append(bits[:z * nb].astype(np.int64).reshape(nb, z))
    if three_sense:
        pattern = reads[0] + 2 * reads[1] + 4 * reads[2]
        values = np.array(three_map, dtype=np.int64)[pattern]
    else:
        values = np.array(one_sense, dtype=np.int64)[reads[0]]
    return [join_lanes(values[column], LLR_BITS) for column in range(nb)]


class Load:
    def __init__(self, bench, fields):
        self.fields = fields
        self.job = fields["job"]
        self.core = fields["core"]
        self.ctx = fields["ctx"]
        self.host = bool(fields["host"])
        self.three_sense = bool(fields["three_sense"])
        self.slots = [fields["slots0"], fields["slots1"], fields["slots2"]]
        self.z, self.nb = CODES[(fields["profile"], fields["bank"])]
        one_sense, three_map = bench.maps[(fields["llr_bank"], fields["llr_map"])]
        self.expected = expected_columns(bench.memory, self.slots, self.three_sense, self.z,
                                         self.nb, one_sense, three_map)
        self.desc = SOFT_LOAD.pack(dict(
            job=fields["job"], slot=fields["slots0"], profile=fields["profile"],
            bank=fields["bank"], gen=fields["gen"], step=fields["step"], host=fields["host"],
            iter_budget=fields["iter_budget"], buf_addr=fields["buf_addr"]))
        self.word = SOFT_LAUNCH.pack(fields)
        self.launched_at = None
        self.first_beat_at = None
        self.done_at = None
        self.cancelled_at = None
        self.returned_at = None
        self.columns = 0
        # reasons the generator may hand the job back: a cancel request or a host launch
        self.cancel_requested = False
        self.requests = []
        self.host_arrived = False
        # a read of the load was offered, and the job was marked when the launch arrived
        self.started = False
        self.kept = False
        self.host_behind = False
        # cycles in the engine, from the first read of each start to the end of a put-back
        self.spans = []
        self.offered_at = None
        self.put_back = False
        self.put_backs = 0
        self.end = Event()

    @property
    def key(self):
        return (self.core, self.ctx)

    @property
    def finished(self):
        return self.done_at is not None or self.returned_at is not None

    @property
    def load_cycles(self):
        return self.done_at - self.launched_at

    def __repr__(self):
        kind = "host" if self.host else "background"
        senses = "three-sense" if self.three_sense else "one-sense"
        return f"job {self.job} ({kind}, {senses}, Z={self.z}, nb={self.nb}, core {self.core} " \
            f"context {self.ctx})"


class LlrGenBench(UnitBench):
    """Drivers and monitors of the generator, stepped from one loop at the falling edge."""

    def __init__(self, dut, test_name, sb_ready_rate=1.0, load_ready_rate=1.0,
                 return_ready_rate=1.0, first_beat_hold=0):
        super().__init__(dut, test_name)
        self.sb_ready_rate = sb_ready_rate
        # a port that stalls requests also delays read data, as a busy bank does
        self.read_wait_rate = 1.0 - sb_ready_rate
        self.last_response = -1
        self.load_ready_rate = [load_ready_rate] * SOFT_CORES
        self.return_ready_rate = return_ready_rate
        self.first_beat_hold = first_beat_hold

        self.memory = [[self.rng.getrandbits(BEAT_BITS) for _ in range(SLOT_WORDS)]
                       for _ in range(SLOTS)]
        self.maps = {}
        for bank in range(2):
            for index in range(8):
                one = [self.rng.randint(-15, 15) for _ in range(2)]
                three = [self.rng.randint(-15, 15) for _ in range(8)]
                self.maps[(bank, index)] = (one, three)

        self.launch_queue = deque()
        self.cancel_queue = deque()
        self.responses = {}
        self.loads = []
        self.contexts = {(c, k): None for c in range(SOFT_CORES) for k in range(CONTEXTS)}
        self.freed_at = {(c, k): -10 for c in range(SOFT_CORES) for k in range(CONTEXTS)}
        self.streaming = None
        self.engine = None
        self.last_read = None
        self.host_checks = deque()
        self.hold_left = [0] * SOFT_CORES
        self.ready_forced = [None] * SOFT_CORES
        self.hold_first_column = [False] * SOFT_CORES
        self.sb_forced = None
        self.load_ready = [0] * SOFT_CORES
        self.return_ready = 0
        self.sb_ready = 0
        self.cancels = []
        self.returns = []
        self.reads = 0
        # jobs whose last background load ended cancelled, with no finished load since
        self.marks = set()

    # setup
    async def start(self, reset_cycles=4):
        dut = self.dut
        self.drive_idle()
        self.drive_tables()
        dut.rst_n.value = 0
        self.start_clock()
        self.check_widths(PORT_STRUCTS)
        # the start state is random and rst_n may never fall, so the first clock edge resets
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        await self.hold_reset(reset_cycles, VALID_OUTPUTS)
        cocotb.start_soon(self.run())
        await self.cycles(2)

    def drive_idle(self):
        dut = self.dut
        for name in INPUTS:
            if name not in ("prof_hdr", "llr_map"):
                getattr(dut, name).value = 0

    def drive_tables(self):
        hdr = 0
        for (profile, bank), (z, nb) in CODES.items():
            hdr |= header_word(z, nb) << (PROF_HDR.width * (profile * 2 + bank))
        self.dut.prof_hdr.value = hdr
        maps = 0
        for (bank, index), (one, three) in self.maps.items():
            maps |= llr_map_word(one, three) << (LLR_MAP.width * (bank * 8 + index))
        self.dut.llr_map.value = maps

    async def reset(self, cycles=5):
        """Reset in mid-traffic, from the falling edge the caller is at: every load is dropped.

        rst_n falls at once, because read data already due would otherwise meet a cleared
        response schedule in the next rising edge.
        """
        self.in_reset = True
        self.drive_idle()
        for load in self.loads:
            if not load.finished:
                load.returned_at = -1
                load.end.set()
        self.launch_queue.clear()
        self.cancel_queue.clear()
        self.responses.clear()
        self.last_response = -1
        self.held.clear()
        self.streaming = None
        self.engine = None
        self.last_read = None
        self.host_checks.clear()
        self.marks.clear()
        for key in self.contexts:
            self.contexts[key] = None
            self.freed_at[key] = -10
        await self.hold_reset(cycles, VALID_OUTPUTS)
        self.in_reset = False

    # stimulus
    def launch(self, job, core, ctx, host, three_sense=False, profile=0, bank=0, llr_bank=0,
               llr_map=0, slots=None):
        if slots is None:
            # slots of live jobs are their own, so a read names its load
            taken = {slot for load in self.loads if not load.finished for slot in load.slots}
            slots = self.rng.sample(sorted(set(range(SLOTS)) - taken), 3)
        fields = dict(job=job, core=core, ctx=ctx, host=int(host), three_sense=int(three_sense),
                      slots0=slots[0], slots1=slots[1], slots2=slots[2], profile=profile, bank=bank,
                      gen=self.rng.getrandbits(8), llr_bank=llr_bank, llr_map=llr_map,
                      step=16 if three_sense else self.rng.randrange(16),
                      iter_budget=self.rng.randint(1, 30), buf_addr=self.rng.getrandbits(58) << 6)
        load = Load(self, fields)
        self.loads.append(load)
        self.launch_queue.append(load)
        return load

    def cancel(self, core, ctx):
        self.cancel_queue.append((core, ctx))

    def hold_core(self, core, value):
        """Force load_ready of a core low (False), high (True) or back to random (None)."""
        self.ready_forced[core] = value

    def hold_at_first_column(self, core):
        """Force load_ready of a core low from the first cycle in which a column 0 is offered to
        it, so that the column waits; hold_core(core, None) releases it."""
        self.hold_first_column[core] = True

    def hold_reads(self, value):
        """Force sb_req_ready low (False), high (True) or back to random (None)."""
        self.sb_forced = value

    def free_context(self, key):
        return self.contexts[key] is None and not any(
            load.key == key for load in self.launch_queue)

    # waiting, each with a cycle watchdog
    async def wait_load(self, load, limit_cycles):
        await self.wait_event(load.end, limit_cycles)

    async def wait_all(self, limit_cycles):
        for load in list(self.loads):
            await self.wait_event(load.end, limit_cycles)

    async def wait_until(self, condition, limit_cycles, what):
        for _ in range(limit_cycles):
            await FallingEdge(self.dut.clk)
            if condition():
                return
        raise AssertionError(f"watchdog: {what} not seen within {limit_cycles} cycles")

    # one loop for every driver and monitor
    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if self.in_reset:
                self.drive_idle()
                continue
            self.drive()
            await ReadOnly()
            if self.in_reset:
                continue
            self.watch()

    def drive(self):
        dut = self.dut
        if self.launch_queue and self.free_launch_slot(self.launch_queue[0]):
            dut.launch_valid.value = 1
            dut.launch.value = self.launch_queue[0].word
        else:
            dut.launch_valid.value = 0
            dut.launch.value = self.rng.getrandbits(SOFT_LAUNCH.width)
        if self.cancel_queue:
            core, ctx = self.cancel_queue.popleft()
            dut.cancel_req_valid.value = 1
            dut.cancel_req_core.value = core
            dut.cancel_req_ctx.value = ctx
            load = self.contexts[(core, ctx)]
            if load is not None:
                load.cancel_requested = True
                load.requests.append(self.cycle)
        else:
            dut.cancel_req_valid.value = 0
            dut.cancel_req_core.value = self.rng.getrandbits(1)
            dut.cancel_req_ctx.value = self.rng.getrandbits(1)

        self.return_ready = int(self.rng.random() < self.return_ready_rate)
        dut.return_ready.value = self.return_ready
        if self.sb_forced is not None:
            self.sb_ready = int(self.sb_forced)
        else:
            self.sb_ready = int(self.rng.random() < self.sb_ready_rate)
        dut.sb_req_ready.value = self.sb_ready
        response = self.responses.pop(self.cycle, None)
        dut.sb_rsp_valid.value = int(response is not None)
        dut.sb_rsp_data.value = response if response is not None else \
            self.rng.getrandbits(BEAT_BITS)

        ready = 0
        offered = self.sample("load_valid")
        for core in range(SOFT_CORES):
            # the column register has settled since the rising edge
            if self.hold_first_column[core] and (offered >> core) & 1 and \
                    self.sample("load_column") == 0:
                self.hold_first_column[core] = False
                self.ready_forced[core] = False
            if self.ready_forced[core] is not None:
                value = int(self.ready_forced[core])
            elif self.hold_left[core]:
                self.hold_left[core] -= 1
                value = 0
            else:
                value = int(self.rng.random() < self.load_ready_rate[core])
            self.load_ready[core] = value
            ready |= value << core
        dut.load_ready.value = ready

    def free_launch_slot(self, load):
        """The job table launches only into a context that the scheduler saw free."""
        return self.contexts[load.key] is None and self.cycle > self.freed_at[load.key] + 1

    def watch(self):
        self.watch_launch()
        self.watch_reads()
        self.watch_loads()
        self.watch_host_launches()
        self.watch_cancels()
        self.watch_returns()
        self.watch_pending()

    def sample(self, name):
        return int(getattr(self.dut, name).value)

    def watch_launch(self):
        if not self.sample("launch_valid"):
            return
        if not self.sample("launch_ready"):
            self.error(f"launch of {self.launch_queue[0]} refused")
            return
        load = self.launch_queue.popleft()
        load.launched_at = self.cycle
        load.kept = not load.host and load.job in self.marks
        self.contexts[load.key] = load
        if load.host:
            self.host_checks.append((self.cycle + 2, load))

    def watch_reads(self):
        valid = self.sample("sb_req_valid")
        request = self.sample("sb_req") if valid else None
        new_offer = valid and self.last_read != request
        self.last_read = request if valid and not self.sb_ready else None
        if new_offer:
            # a load offers its first read, word 0 of its first slot, in the cycle after it starts
            fields = SB_REQ.unpack(request)
            for load in self.contexts.values():
                if load is not None and fields["word"] == 0 and fields["slot"] == load.slots[0] \
                        and (load is not self.engine or load.put_back):
                    self.start_seen(load)
        if not self.handshake("sb_req", valid, request, self.sb_ready):
            return
        fields = SB_REQ.unpack(request)
        if fields["write"]:
            self.error("write on the read port")
        if fields["word"] >= SLOT_WORDS:
            self.error(f"read of word {fields['word']} past the slot")
            data = 0
        else:
            data = self.memory[fields["slot"]][fields["word"]]
        due = self.cycle + READ_LATENCY
        if self.rng.random() < self.read_wait_rate:
            due += self.rng.randint(1, READ_WAIT_MAX)
        due = max(due, self.last_response + 1)
        self.last_response = due
        self.responses[due] = data
        self.reads += 1

    def start_seen(self, load):
        """A load starts in the cycle before its first read. A load put back left the engine in
        the cycle before that start, once its entry was queued again."""
        previous = self.engine
        if previous is not None and previous.put_back:
            previous.spans[-1][1] = self.cycle - 2
            previous.put_back = False
        load.started = True
        load.spans.append([self.cycle, None])
        load.offered_at = None
        self.engine = load

    def watch_host_launches(self):
        """Llr generator, Cancels and returns: a host launch taken in cycle H puts back the
        background load in the engine if that load has offered no column by H + 2, unless the
        launch is dropped in H + 1. Otherwise a kept load goes on and one not kept is cancelled."""
        while self.host_checks and self.host_checks[0][0] <= self.cycle:
            due, host = self.host_checks.popleft()
            load = self.engine
            if load is None or load.host or load.finished or load.put_back or load.host_arrived \
                    or load.host_behind or load.spans[-1][0] > due - 1:
                continue
            if due - 1 in host.requests:
                continue
            if load.offered_at is not None:
                if load.kept:
                    load.host_behind = True
                else:
                    load.host_arrived = True
            else:
                load.put_back = True
                load.put_backs += 1

    def left_engine(self, load):
        """Whether the load was handed back by the engine rather than dropped while queued."""
        if load.host_arrived:
            return True
        if not load.requests:
            return load.started
        request = load.requests[0]
        return any(begin <= request and (end is None or request <= end)
                   for begin, end in load.spans)

    def watch_loads(self):
        valid_word = self.sample("load_valid")
        if valid_word & (valid_word - 1):
            self.error(f"load_valid {valid_word:02b} to both cores")
        for core in range(SOFT_CORES):
            valid = (valid_word >> core) & 1
            beat = None
            if valid:
                beat = (self.sample("load_ctx"), self.sample("load_column"),
                        self.sample("load_llr"), self.sample("load_last"),
                        self.sample("load_desc"))
            if valid:
                load = self.contexts[(core, beat[0])]
                if load is not None and load.offered_at is None:
                    load.offered_at = self.cycle
                if load is not None and load.put_back:
                    self.error(f"column {beat[1]} offered by {load}, which was put back")
            if self.handshake(f"load to core {core}", valid, beat, self.load_ready[core]):
                self.take_beat(core, *beat)
            elif valid and beat[1] == 0 and self.first_beat_hold and \
                    self.ready_forced[core] is None and not self.hold_left[core]:
                self.hold_left[core] = self.rng.randint(0, self.first_beat_hold)

    def take_beat(self, core, ctx, column, llr, last, desc):
        load = self.contexts[(core, ctx)]
        if load is None:
            self.error(f"beat to core {core} context {ctx}, which holds no launch")
            return
        if load.cancelled_at is not None:
            self.error(f"beat to {load} after its cancel")
            return
        if self.streaming is not None and self.streaming is not load:
            self.error(f"beat of {load} while {self.streaming} is still streaming")
        self.streaming = load
        if load.columns == 0:
            load.first_beat_at = self.cycle
        if column != load.columns:
            self.error(f"{load}: column {column}, expected {load.columns}")
        elif llr != load.expected[column]:
            seen = split_lanes(llr, LANES, LLR_BITS)
            want = split_lanes(load.expected[column], LANES, LLR_BITS)
            lanes = [lane for lane in range(LANES) if seen[lane] != want[lane]]
            self.error(f"{load}: column {column} differs in {len(lanes)} lanes, first {lanes[:4]}")
        if desc != load.desc:
            self.error(f"{load}: load_desc {SOFT_LOAD.unpack(desc)}, expected "
                       f"{SOFT_LOAD.unpack(load.desc)}")
        if last != int(column == load.nb - 1):
            self.error(f"{load}: load_last {last} at column {column} of {load.nb}")
        load.columns += 1
        if last or load.columns == load.nb:
            load.done_at = self.cycle
            self.marks.discard(load.job)
            self.streaming = None
            self.contexts[load.key] = None
            self.freed_at[load.key] = self.cycle
            load.end.set()

    def watch_cancels(self):
        word = self.sample("cancel_valid")
        if not word:
            return
        if word & (word - 1):
            self.error("cancel_valid to both cores")
        core = 0 if word & 1 else 1
        ctx = self.sample("cancel_ctx")
        load = self.contexts[(core, ctx)]
        self.cancels.append((self.cycle, core, ctx))
        if load is None:
            self.error(f"cancel of core {core} context {ctx}, which holds no launch")
            return
        if load.columns == 0:
            self.error(f"cancel of {load}, which took no beat")
        if load.cancelled_at is not None:
            self.error(f"second cancel of {load}")
        load.cancelled_at = self.cycle
        if self.streaming is load:
            self.streaming = None

    def watch_returns(self):
        valid = self.sample("return_valid")
        data = self.sample("return_data") if valid else None
        if not self.handshake("return", valid, data, self.return_ready):
            return
        fields = SOFT_RETURN.unpack(data)
        if fields["suspended"]:
            self.error(f"return of job {fields['job']} with suspended {fields['suspended']}")
        held = [load for load in self.contexts.values()
                if load is not None and load.job == fields["job"]]
        if not held:
            self.error(f"return of job {fields['job']}, which is held in no context")
            return
        load = held[0]
        if load.columns and (load.cancelled_at is None or load.cancelled_at >= self.cycle):
            self.error(f"return of {load} after {load.columns} beats without a cancel before it")
        if not (load.cancel_requested or (load.host_arrived and not load.host)):
            kept = " kept" if load.kept else ""
            put_back = " put back" if load.put_backs else ""
            self.error(f"return of{kept}{put_back} {load}, which nothing cancelled")
        if not load.host and self.left_engine(load):
            self.marks.add(load.job)
        load.put_back = False
        if self.streaming is load:
            self.streaming = None
        load.returned_at = self.cycle
        self.returns.append((self.cycle, load))
        self.contexts[load.key] = None
        self.freed_at[load.key] = self.cycle
        load.end.set()

    def watch_pending(self):
        word = self.sample("pending")
        for (core, ctx), load in self.contexts.items():
            seen = (word >> (core * CONTEXTS + ctx)) & 1
            if load is not None and load.launched_at < self.cycle and not seen:
                self.error(f"pending low for {load}")
            if load is None and self.cycle > self.freed_at[(core, ctx)] and seen:
                self.error(f"pending high for the free core {core} context {ctx}")

    def check(self):
        """Final checks of a test: no error, every load ended, the right way."""
        for load in self.loads:
            if load.returned_at == -1:
                continue
            if not load.finished:
                self.error(f"{load} never ended")
            elif load.done_at is not None and load.columns != load.nb:
                self.error(f"{load} ended after {load.columns} of {load.nb} columns")
            if load.put_back:
                self.error(f"{load} was put back and never started again")
        if self.responses:
            self.error(f"{len(self.responses)} reads still in flight at the end")
        self.report()
