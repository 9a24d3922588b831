import numpy as np

import cocotb
from cocotb.triggers import RisingEdge

from kyl_model import block, hard, soft
from kyl_model.block import LEVEL_UPDATE, STATUS_OK
from kyl_model.track import (ADD_DELAY, CHANGE_LAG, NUM_GROUPS, TrackModel, to_bits,
                             to_signed)

import codes
from bench import BUF_BASE, BUF_STRIDE, DATA_ID, Bench


class UntimedTracking:
    """Tracking checks for a run whose completion port holds records back, so that the cycle in
    which a sample entered the queue is not known. The tracking model takes each sample when its
    record is first seen, which keeps the order of the records. The engine alone changes shifts,
    so every sample's outcome, the counts, and each group's sequence of shifts follow from that
    order, and they are checked exactly against a second model that takes the same samples one
    at a time. The shift bound by a submission and IRQ_STATUS.TRACK are judged within the cycles
    that the queue allows. The timing and round-robin order of the level-update port are left
    unchecked. Mixed in ahead of a Bench class."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, track_exact=False, **kwargs)
        self.order = TrackModel()
        self.bindings = []
        self.queue_wait = 0
        self.cpl_since = None
        self.lvl_quiet = 0
        reset = self.model.reset

        def model_reset():
            reset()
            self.untimed_reset()
        self.model.reset = model_reset
        self.untimed_reset()

    def untimed_reset(self):
        track = self.model.track
        self.order = TrackModel()
        self.bindings = []

        # a change may show before the model makes it, by up to the longest wait in the queue,
        # and an engine change may wait in the queue unseen while a record is offered
        def recent_change(cycle, lag=CHANGE_LAG):
            offered = self.cpl_since is not None and self.cpl_since <= cycle - ADD_DELAY
            return offered or any(c.cycle - self.queue_wait - ADD_DELAY <= cycle < c.cycle + lag
                                  for c in track.changes if c.source == "engine")
        track.recent_change = recent_change

    def sample(self):
        # the first cycle of the queue's current run of offers
        offered = self.high("cpl_valid")
        if offered and self.cpl_since is None:
            self.cpl_since = self.cycle
        elif not offered:
            self.cpl_since = None
        super().sample()

    def track_sample(self, job, record, where):
        if not self.model.is_track_sample(job, record):
            return
        output = job.outputs[-1] if job.outputs else None
        earliest = output.last_b_cycle if output is not None and output.last_b_cycle else \
            job.admit_cycle
        self.queue_wait = max(self.queue_wait, self.cycle - 1 - earliest)
        # taken from the cycle before it was seen, even where the first offer tells the entry
        self.cpl_offer = None
        super().track_sample(job, record, where)

        # the same sample alone in the second model's pipeline
        order = self.order
        sample = order.completion(order.now, job.sub.get("track_group", 0),
                                  job.sub.get("read_shift", 0), record["corr_0to1"],
                                  record["corr_1to0"], job=job.id)
        order.configs = [(None, self.model.track.config_for(job.track_sample.entry))]
        for _ in range(ADD_DELAY + 2):
            order.end_of_cycle()
        timed = job.track_sample

        def judge():
            if (timed.outcome, timed.shift_after) != (sample.outcome, sample.shift_after):
                self.error(f"job {job.id}: the tracking model's sample is {timed.outcome} "
                           f"(shift {timed.shift_after}) from the cycle the record was seen, "
                           f"{sample.outcome} (shift {sample.shift_after}) when taken alone, so "
                           f"the entry cycle decided the outcome")
        self.deferred.append((self.cycle + ADD_DELAY + 1, judge))

    def sense_request(self, request, bits, faults):
        job = self.model.jobs.get(request["job"])
        if job is not None and job.sub.get("track_en") and not job.steps:
            # the shift bound at admission, judged once the changes around it are known
            seen = to_signed(request["level_shift"])
            self.bindings.append((job.id, job.sub.get("track_group", 0), job.admit_cycle, seen))
            job.level_shift = seen
        super().sense_request(request, bits, faults)

    def level_port(self, cycle):
        if not self.high("lvl_valid"):
            self.lvl_quiet += 1
            if self.lvl_offer is not None:
                self.error(f"lvl_valid fell while group {self.lvl_offer[0]} waited for lvl_ready")
                self.lvl_offer = None
            return
        self.lvl_quiet = 0
        update = LEVEL_UPDATE.unpack(self.word("lvl_data"))
        offer = (update["group"], update["shift"])
        if self.lvl_offer is not None and offer != self.lvl_offer:
            self.error(f"level update changed from {self.lvl_offer} to {offer} before lvl_ready")
        self.lvl_offer = offer
        if self.lvl_ready_now:
            shift = to_signed(offer[1])
            self.level_updates.append((offer[0], shift, cycle))
            self.delivered_shift[offer[0]] = shift
            self.lvl_offer = None

    async def levels_settled(self, limit=5_000):
        """Every group's shift delivered and the port idle for 20 cycles."""
        track = self.model.track
        await self.wait_for(lambda: not track.in_flight() and self.lvl_quiet >= 20 and
                            all(self.delivered_shift[g] == track.shift_of(g)
                                for g in range(NUM_GROUPS)), limit,
                            "the level-update port to send the shift of every group")

    def check_untimed(self):
        """The level updates of each group against its shifts in the model, allowing the merging
        of changes that waited, and each bound shift against the shifts its group held from the
        admission to the longest wait in the queue after it."""
        track = self.model.track
        for group in range(NUM_GROUPS):
            shifts = [0] + [c.new for c in track.changes if c.group == group]
            sent = [shift for g, shift, _ in self.level_updates if g == group]
            position = len(shifts)
            for shift in reversed(sent):
                position -= 1
                while position >= 0 and shifts[position] != shift:
                    position -= 1
                if position < 0:
                    self.error(f"group {group}: level updates {sent} are not the shifts "
                               f"{shifts} in order with merged changes")
                    break
            if not sent or sent[-1] != shifts[-1]:
                self.error(f"group {group}: last level update {sent[-1:]}, the group holds "
                           f"{shifts[-1]}")
        late = self.queue_wait + ADD_DELAY
        for job, group, admitted, seen in self.bindings:
            allowed = {track.held(group, c)[0] for c in range(admitted, admitted + late + 1)}
            if seen not in allowed:
                self.error(f"job {job} of group {group} admitted in cycle {admitted} bound "
                           f"{seen}, the group held {sorted(allowed)} from then to {late} cycles "
                           f"later")
        self.cover["tracking under completion backpressure"] += 1

    async def finish(self, counters=True):
        await self.drain()
        await self.levels_settled()
        self.check_untimed()
        await super().finish(counters)


def exact_bench(dut, seed, **options):
    """A testbench on which the entry cycle of every completion record is known: the port takes
    each record at once and the ring stays off. The other ports never stall, so the same stimulus
    gives the same cycles."""
    settings = dict(cpl_ready=1.0, sub_gap=0.0, sreq_ready=1.0, axis_pause=0.0, axi_pause=0.0,
                    latency=(6, 6))
    settings.update(options)
    return Bench(dut, seed=seed, **settings)


# the one-sense map that the testbench loads by default, and the default iteration budget
ONE_SENSE_MAP = soft.LlrMap.from_word(block.llr_map_word([7, -7], [7, 5, 3, 1, -1, -3, -5, -7]))
SOFT_BUDGET = 10


def crafted_read(profile, x, corr_0to1, corr_1to0, rng, attempts=200, by_soft=False):
    """A read of codeword x with exactly these errors (read 0 where x is 1, and read 1 where x is
    0) that the hard decoder corrects back to x, so the corrections are known. With by_soft the
    hard decoder must fail on it and the one-sense soft decode of the same step correct it."""
    ones = np.flatnonzero(x == 1)
    zeros = np.flatnonzero(x == 0)
    for _ in range(attempts):
        y = x.copy()
        y[rng.choice(ones, corr_0to1, replace=False)] = 0
        y[rng.choice(zeros, corr_1to0, replace=False)] = 1
        result = hard.decode(profile, y)
        if by_soft and not result.success:
            result = soft.decode_fixed(profile, ONE_SENSE_MAP.map_one(y), SOFT_BUDGET)
        elif by_soft:
            continue
        if result.success and np.array_equal(result.x, x):
            return y
    raise ValueError(f"no read with {corr_0to1} and {corr_1to0} errors decodes on {profile.name}")


class TrackEnv:
    """Tracking stimulus on the top-level testbench: crafted first reads, register settings and
    window reads, all judged by the testbench's model."""

    def __init__(self, bench, profile="tiny"):
        self.bench = bench
        self.profile = codes.get_profile(profile)
        # the same code without user data or metadata, whose steps make no data write
        self.empty = self.profile.copy()
        self.empty.user_bytes = 0
        self.empty.meta_bytes = 0
        self.rng = np.random.default_rng(bench.seed + 11)
        self.next_id = 0
        self.pages = {}

    @property
    def track(self):
        return self.bench.model.track

    async def setup(self, retry=None, **settings):
        await self.bench.setup({0: self.profile, 1: self.empty}, retry=retry)
        await self.configure(**settings)

    async def configure(self, enable=True, polarity=False, window=None, fraction=None,
                        floor=None, step=None, limits=None):
        bench = self.bench
        if window is not None:
            await bench.write(block.REG_TRACK_WINDOW, window)
        if fraction is not None:
            await bench.write(block.REG_TRACK_FRACTION, fraction)
        if floor is not None:
            await bench.write(block.REG_TRACK_FLOOR, floor)
        if step is not None:
            await bench.write(block.REG_TRACK_STEP, step)
        if limits is not None:
            lower, upper = limits
            await bench.write(block.REG_TRACK_LIMITS, to_bits(lower) | to_bits(upper) << 8)
        await bench.write(block.REG_TRACK_CTRL, int(enable) | int(polarity) << 1)
        # a sample that enters within 4 cycles of a register write may see either value
        await bench.cycles(8)

    def page(self, corr_0to1, corr_1to0, die=0, empty=False, by_soft=False):
        """A stored page whose first read needs exactly these corrections. Pages of one count are
        reused, so a test can send the same page many times. An empty page is of the code without
        data, profile 1. A page by_soft needs the one-sense soft decode of its first read."""
        key = (corr_0to1, corr_1to0, die, empty, by_soft)
        if key not in self.pages:
            profile = self.empty if empty else self.profile
            page_key = self.bench.new_page(profile, die=die)
            page = self.bench.pages[page_key]
            if corr_0to1 or corr_1to0:
                page.reads[(0, 0)] = crafted_read(profile, page.x, corr_0to1, corr_1to0,
                                                  self.rng, by_soft=by_soft)
            self.pages[key] = page_key
        return self.pages[key]

    def job_id(self):
        """The next id, in turn, that is neither live nor queued."""
        free = set(self.bench.free_ids())
        for _ in range(block.NUM_JOBS):
            job = self.next_id
            self.next_id = (self.next_id + 1) % block.NUM_JOBS
            if job in free:
                return job
        raise RuntimeError("every job id is in use")

    def submit(self, group, corr=(6, 2), read_shift=None, track_en=1, job=None, urgent=False,
               page=None, fixed=False, empty=False, **fields):
        """One job of the group whose first read needs the corrections corr. read_shift defaults
        to the shift that the sequencers last received for the group, at which they sensed the
        first read. fixed gives a buffer, tag and deadline that depend on the id alone."""
        bench = self.bench
        job = self.job_id() if job is None else job
        if read_shift is None:
            read_shift = bench.delivered_shift[group]
        if fixed:
            fields.setdefault("buf_addr", BUF_BASE + job * BUF_STRIDE)
            fields.setdefault("tag", job)
            fields.setdefault("deadline", 50_000 + job)
        if empty:
            fields["profile"] = 1
        page = page if page is not None else self.page(*corr, empty=empty)
        return bench.submit(job, page, urgent=urgent, track_group=group, track_en=track_en,
                            read_shift=to_bits(read_shift), **fields)

    # write responses held back, so that records enter the queue together on release
    def hold_responses(self, hold):
        channel = self.bench.ram.b_channel
        channel.clear_pause_generator()
        channel.pause = hold

    async def outputs_waiting(self, count, minimum=None, limit=20_000, settle=60):
        """Wait until count data bursts wait for their responses, or until at least minimum do and
        no more have come for 300 cycles, because the output path holds only a few finished steps
        whose responses are missing. Then wait for the post-decode checks to end."""
        bench = self.bench
        minimum = count if minimum is None else minimum
        seen = [0, bench.cycle]

        def enough():
            waiting = len(bench.b_waiting[DATA_ID])
            if waiting != seen[0]:
                seen[:] = [waiting, bench.cycle]
            return waiting >= count or (waiting >= minimum and bench.cycle - seen[1] > 300)
        try:
            await bench.wait_for(enough, limit, f"{minimum} to {count} data bursts to wait for "
                                                f"their responses")
        finally:
            bench.log.info("%d data bursts wait for their responses", len(bench.b_waiting[DATA_ID]))
        await bench.cycles(settle)

    # judging
    async def check_groups(self, groups):
        """Read the window of each group; the testbench judges every read."""
        values = {}
        for group in groups:
            values[group] = await self.bench.read_track_window(group)
        return values

    async def check_counters(self):
        for address in sorted(block.TRACK_COUNTERS):
            await self.bench.read(address)

    async def settle(self, limit=20_000):
        await self.bench.drain(limit=limit, settle=20)
        await self.bench.levels_settled()

    def samples(self, group=None):
        return [s for s in self.track.samples if group is None or s.group == group]

    def outcomes(self, group=None):
        return [s.outcome for s in self.samples(group)]

    def require(self, condition, message):
        if not condition:
            self.bench.error(message)

    def require_ok(self, subs):
        for sub in subs:
            job = next((j for _, j in self.bench.completions if j.sub is sub), None)
            if job is None or job.completion["status"] != STATUS_OK:
                self.bench.error(f"job {sub['job']} did not complete with status ok")

    def back_to_back(self, group=None):
        """Pairs of samples that entered the queue in consecutive cycles."""
        entries = sorted(s.entry for s in self.samples(group))
        return sum(1 for first, second in zip(entries, entries[1:]) if second == first + 1)


async def at_offsets(bench, actions):
    """Run each action in the cycle offset after the current one, in order of offset."""
    start = bench.cycle
    for offset, action in sorted(actions, key=lambda item: item[0]):
        while bench.cycle - start < offset:
            await RisingEdge(bench.dut.clk)
        action()


def start_apb_write(bench, address, data, results):
    """An APB write whose setup phase is the current cycle; its completed transfer is appended
    to results."""
    async def write():
        results.append(await bench.raw_apb_write(address, data, after_reset=False))
    return cocotb.start_soon(write())


def start_apb_read(bench, address, results, limit=64):
    """An APB read whose setup phase is the next cycle; (first cycle of the access phase,
    completed transfer) is appended to results. The read is judged by the testbench as any
    other."""
    dut = bench.dut

    async def read():
        async with bench.apb_lock:
            start = bench.cycle + 2
            before = len(bench.apb_log)
            bench.apb_expect.append(dict(write=False, addr=address, expect=None, check=True))
            dut.apb_paddr.value = address
            dut.apb_pwrite.value = 0
            dut.apb_psel.value = 1
            dut.apb_penable.value = 0
            await RisingEdge(dut.clk)
            dut.apb_penable.value = 1
            for _ in range(limit):
                await RisingEdge(dut.clk)
                if len(bench.apb_log) > before:
                    break
            dut.apb_psel.value = 0
            dut.apb_penable.value = 0
        if len(bench.apb_log) == before:
            bench.error(f"the APB read at {address:#05x} did not complete in {limit} cycles")
            results.append((start, None))
            return
        results.append((start, bench.apb_log[before]))
    return cocotb.start_soon(read())

