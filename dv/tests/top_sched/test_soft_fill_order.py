import time

import cocotb
import numpy as np
from cocotb.handle import ArrayObject

from kyl_model import block, soft

import codes
from sched_env import Traffic
from bench import BenchError
from kyl_bench import FILL_REQ, SOFT_LOAD
from pool_env import (CTX_FREE, CTX_RUNNING, DEFAULT_MAP, START_BOUND, SoftBench, busy_page,
                      child, read_bit, read_lanes, soft_core_handle, sweep_variant)
from aging import CANCEL, fill_cycles, iteration_cycles, soft_attempt_cycles
from test_soft_starvation import sensed_page
from test_soft_kept_loads import (FIRST_OFFER, PoolTrace, handbacks, held_sensings, hold_jobs,
                                  host_start, judge_start, soft_masks, start_bound)

PRODUCTION = 0
# two codes of the production size with no user data or metadata, so the hard jobs write nothing
# and each one misses the schedule cache of its hard core
HARD_PROFILES = (1, 2)
HOST_CLASS = 0
HARD_CLASS = 1
BACKGROUND_CLASS = 2
OTHER_CLASS = 3
HARD_JOBS = 12
HOST_BUDGET = 4
BACKGROUND_BUDGET = 3
OTHER_BUDGET = 30
HOST_ERRORS = 20

# soft core 7 takes background work only; between trials soft core 6 refuses class 3, so the
# job that soft core 7 runs throughout is always placed there again
TRIAL_MASKS = soft_masks(0xF, 0xE)
IDLE_MASKS = soft_masks(0x7, 0xE)
# iterations that the job on soft core 7 must have left when a trial begins, so that it runs
# through the trial
OTHER_LEFT = 8

OTHER_DIE = 0
BACKGROUND_DIE = 1
HOST_DIE = 2
HARD_DIES = range(3, 3 + HARD_JOBS)
SECOND_HOST_DIE = 3 + HARD_JOBS

# release of the background read after the hard reads, and of the host read before the end of
# the background read, in cycles; a host read released 120 cycles after that end meets the
# background load done and its context waiting for the fill
DELAYS = (0, 150)
LEADS = (200, 30, -120)
ROUNDS = 2
MORE_ROUNDS = 1
LEAD_JITTER = 12

# cycles after the host launch in which a cancel of the background load for it is handed back
CANCEL_WINDOW = 64
# The host fill is requested with the first column of its load. The testbench allows this many
# cycles from the column to the rise of the request, because no document gives the cycle.
REQUEST_SLACK = 8


def empty_code(profile, number):
    code = sweep_variant(profile, number)
    code.user_bytes = 0
    code.meta_bytes = 0
    code.name = f"{profile.name}_empty{number}"
    return code


def host_page(bench, profile, die, tries=40):
    """A soft-attempt page with HOST_ERRORS bit errors in sensing 0 and none in sensings 1 and 2,
    which the model's soft decode corrects in one iteration."""
    llr_map = soft.LlrMap(*DEFAULT_MAP)
    for _ in range(tries):
        user = bench.nprng.integers(0, 256, profile.user_bytes, dtype=np.uint8).tobytes()
        meta = bench.nprng.integers(0, 256, profile.meta_bytes, dtype=np.uint8).tobytes()
        x = codes.encode(profile, user, meta)
        first = x.copy()
        first[bench.nprng.choice(x.size, HOST_ERRORS, replace=False)] ^= 1
        sensings = [first, x.copy(), x.copy()]
        result = bench.codec.soft_decode(profile, llr_map.map_three(*sensings), HOST_BUDGET)
        if result.success and result.iterations == 1 and np.array_equal(result.x, x) and \
                bench.codec.check(profile, result.x, first).crc_ok:
            return sensed_page(bench, profile, x, user, meta, sensings, die)
    raise AssertionError(f"no page of {profile.name} with {HOST_ERRORS} errors converging in one "
                         f"iteration in {tries} tries")


class ReadEnds:
    """The cycle at which each packet of a job ended on the sensing port."""

    def __init__(self, bench):
        self.ends = {}
        sequencer = bench.seq_model
        forward = sequencer.on_packet_end

        def ended(packet, cycle):
            self.ends.setdefault(packet.request["job"], []).append(cycle)
            forward(packet, cycle)
        sequencer.on_packet_end = ended

    def last(self, job, after, count):
        ends = [cycle for cycle in self.ends.get(job, []) if cycle > after]
        return ends[count - 1] if len(ends) >= count else None


class FillOrder:
    """After a commit of every profile, twelve hard jobs keep the fill bus busy while a
    background soft attempt J opens its load on soft core 6, so that the fill of its context
    waits. A host soft attempt H that becomes eligible during that load is placed beside it."""

    def __init__(self, bench, trace, production, hard_codes):
        self.bench = bench
        self.trace = trace
        self.production = production
        self.hard_codes = hard_codes
        self.reads = ReadEnds(bench)
        # the host load behind a cancel or a put-back of the background load
        self.margin = start_bound(production, CANCEL)
        self.jobs = Traffic(bench, ids=range(0, 100))
        self.held = set()
        hold_jobs(bench, self.held)
        self.records = []

    def submit_held(self, page, **fields):
        job = self.jobs.submit(page, **fields)
        self.held.add(job)
        return job

    def release(self, jobs):
        jobs = set(jobs)
        self.held -= jobs
        self.bench.seq_model.release(lambda packet: packet.request["job"] in jobs)
        return self.bench.cycle

    def other_running(self):
        """The job on soft core 7 runs with OTHER_LEFT iterations or more to go."""
        return any(c.state == CTX_RUNNING and not c.host and
                   c.iterations <= OTHER_BUDGET - OTHER_LEFT
                   for c in self.bench.probes.contexts[1])

    def time_left(self, background, host):
        """Cycles until the end of the background read, were the host read released now: the
        sensing port takes one beat a cycle from a channel drawn among those with a packet
        ready."""
        queues = self.bench.seq_model.queues
        beats = sum(len(packet.beats) - packet.sent for queue in queues for packet in queue
                    if packet.request["job"] == background)
        others = sum(1 for queue in queues if queue and
                     queue[0].request["job"] not in (background, host))
        return beats * (others + 2)

    def first_write(self, job, after):
        entry = next((j for j in reversed(self.bench.admitted) if j.id == job), None)
        if entry is None:
            return None
        cycles = [o.first_aw_cycle for o in entry.outputs if o.first_aw_cycle is not None]
        return min((c for c in cycles if c > after), default=None)

    async def open_trial(self, masks):
        """Waits for soft core 6 to be idle, commits every profile so that each cache is cold, and
        submits the held hard jobs and the background job; returns both."""
        bench = self.bench
        core6 = bench.probes.contexts[0]
        await bench.wait_for(lambda: all(c.state == CTX_FREE for c in core6) and
                             self.other_running(), 60_000,
                             "soft core 6 to be idle beside the background job of soft core 7")
        await bench.set_sched(masks=masks)
        for index in (PRODUCTION,) + HARD_PROFILES:
            await bench.write(block.REG_COMMIT, index)

        hard = [self.submit_held(bench.new_page(self.hard_codes[count % 2], die=die),
                                 profile=HARD_PROFILES[count % 2], job_class=HARD_CLASS)
                for count, die in enumerate(HARD_DIES)]
        background = self.submit_held(busy_page(bench, self.production, die=BACKGROUND_DIE),
                                      profile=PRODUCTION, job_class=BACKGROUND_CLASS,
                                      start_step=block.STEP_SOFT, iter_budget=BACKGROUND_BUDGET)
        return hard, background

    async def run(self, number, delay, lead):
        bench = self.bench
        hard, background = await self.open_trial(TRIAL_MASKS)
        host = self.submit_held(host_page(bench, self.production, HOST_DIE), profile=PRODUCTION,
                                job_class=HOST_CLASS, start_step=block.STEP_SOFT,
                                iter_budget=HOST_BUDGET)
        await bench.wait_for(lambda: all(held_sensings(bench, j) == 3
                                         for j in (background, host)) and
                             all(held_sensings(bench, j) == 1 for j in hard), 20_000,
                             "every sensing held")

        # the hard reads first, then the background read, then the host read near its end
        begun = self.release(hard)
        if delay:
            await bench.cycles(delay)
        self.release([background])
        aim = lead + bench.rng.randint(-LEAD_JITTER, LEAD_JITTER)
        if aim > 0:
            while self.time_left(background, host) > aim:
                await bench.cycles(1)
        else:
            await bench.wait_for(lambda: self.reads.last(background, begun, 3) is not None,
                                 10_000, f"the read of background job {background} to end")
            await bench.cycles(-aim)
        released = self.release([host])
        await bench.wait_for(lambda: host_start(bench, host, released) is not None, 10_000,
                             f"host job {host} to start on a soft core")
        start = host_start(bench, host, released)
        await bench.set_sched(masks=IDLE_MASKS)
        for job in [host, background] + hard:
            await bench.wait_job(job, 40_000)
        self.judge(number, delay, lead, begun, released, background, host, start)

    def judge(self, number, delay, lead, begun, released, background, host, start):
        bench = self.bench
        probes = bench.probes
        trace = self.trace
        launch = trace.launch_of(host, released)
        background_launch = trace.launch_of(background, begun)
        if launch is None or background_launch is None:
            bench.error(f"trial {number}: launches of host job {host} ({launch}) or of "
                        f"background job {background} ({background_launch}) not seen")
            return
        read_end = self.reads.last(background, begun, 3)
        host_read_end = self.reads.last(host, begun, 3)
        opened = trace.first_column(background, background_launch[0])
        ended = trace.last_column(background, background_launch[0])
        host_first = trace.first_column(host, launch[0])
        cancels = handbacks(bench, background, begun)
        dispatched = probes.host_dispatches.get(host, (None, None))

        # where the host launch found the background load; a load whose last column the core
        # takes just after the launch has completed, as one that ended before it
        if cancels and launch[0] <= cancels[0] <= launch[0] + CANCEL_WINDOW:
            case = "cancelled"
        elif opened is None or opened > launch[0] + 2:
            case = "put back"
        elif ended is not None and not (cancels and cancels[0] < ended) and \
                ended <= launch[0] + CANCEL_WINDOW:
            case = "load done"
        else:
            case = None
        # the background job is the only one of the trial with a load on soft core 6; a cancel
        # frees its context, which drops the request, so the request is looked for at the launch
        waiting = [r for r in trace.waiting_requests(0, launch[0])
                   if r["host"] == 0 and r["rise"] > begun]
        beside = dispatched[0] is not None and background_launch[2] == 0 and \
            background_launch[0] < dispatched[0] and not any(c < dispatched[0] for c in cancels)
        reached = bool(waiting) and beside and start["core"] == 0 and case is not None

        asked = next((r["rise"] for r in trace.requests if r["core"] == 0 and r["host"] == 1 and
                      host_first is not None and r["rise"] >= host_first), None)
        if reached and (asked is None or asked > host_first + REQUEST_SLACK):
            bench.error(f"trial {number}: the load of host job {host} took its first column at "
                        f"cycle {host_first} while the fill request of background job "
                        f"{background} raised at {waiting[0]['rise']} waited, and the host fill "
                        f"was requested at {asked}, not within {REQUEST_SLACK} cycles")
        if len(cancels) > 1:
            bench.error(f"trial {number}: background job {background} was handed back at "
                        f"cycles {cancels}, once at most expected")
        if start["core"] != 0:
            bench.error(f"trial {number}: host job {host} started on soft core 7, whose mask "
                        f"takes no host work")
        figure, own, bound = judge_start(bench, f"trial {number} ({case})", host, start,
                                         launch[0], self.margin)
        write = self.first_write(host, released)
        record = dict(number=number, delay=delay, lead=lead, case=case, reached=reached,
                      host=host, background=background, read_end=read_end,
                      host_released=released, lead_seen=read_end - released if read_end else None,
                      host_read_end=host_read_end, background_launch=background_launch[0],
                      background_first=opened, background_last=ended, cancels=cancels,
                      rise=start["rise"], dispatch=dispatched[0], launch=launch[0],
                      host_first=host_first, host_request=asked, start=start["start"],
                      first_write=write,
                      read_to_write=write - host_read_end if write and host_read_end else None,
                      waiting=[(r["line"], r["rise"], r["taken"]) for r in waiting],
                      fills=[f for f in trace.fills if f[1] == 0 and
                             background_launch[0] <= f[0] <= start["start"]],
                      figure=figure, own_e=own, bound=bound)
        self.records.append(record)
        bench.log.info("trial %d: %s", number, record)
        if not reached:
            bench.log.info("trial %d: the scene was not reached (host launch %s, background fill "
                           "waiting %s, host placed beside the background job %s)", number, case,
                           bool(waiting), beside)

    def reached(self, delay=None, lead=None, cases=None):
        return [r for r in self.records if r["reached"] and
                (delay is None or r["delay"] == delay) and (lead is None or r["lead"] == lead) and
                (cases is None or r["case"] in cases)]

    def missing(self):
        """Parts of the scene that no trial has reached yet."""
        found = [f"a = {delay}, lead {lead}" for delay in DELAYS for lead in LEADS
                 if not self.reached(delay, lead)]
        if not self.reached(cases=("cancelled",)):
            found.append("a host launch cancelling the streaming background load")
        if not self.reached(cases=("load done",)):
            found.append("a host launch after the end of the background load, whose context "
                         "waits for its fill")
        return found


async def cold_scene(dut, seed, max_cycles, epoch):
    """Bench, the three codes committed cold and the background job that soft core 7 keeps
    throughout; the returned flag stops its resubmission."""
    bench = SoftBench(dut, seed=seed, max_cycles=max_cycles, cpl_ready=1.0, sreq_ready=1.0,
                      latency=(1, 4), axis_pause=0.0, axi_pause=0.0, sub_gap=0.0)
    await bench.start()
    production = codes.get_profile("production")
    hard_codes = [empty_code(production, number) for number in HARD_PROFILES]
    profiles = {PRODUCTION: production, HARD_PROFILES[0]: hard_codes[0],
                HARD_PROFILES[1]: hard_codes[1]}
    await bench.setup(profiles, epoch=epoch)
    # both banks hold the same codes, so a commit alone leaves every cache cold
    for index, code in profiles.items():
        await bench.load_profile(index, code, commit=False)
    await bench.set_sched(masks=IDLE_MASKS)
    trace = PoolTrace(bench)

    other_page = busy_page(bench, production, die=OTHER_DIE)
    others = Traffic(bench, ids=range(100, 128))
    running = [True]

    def submit_other(*_):
        if running[0]:
            others.submit(other_page, profile=PRODUCTION, job_class=OTHER_CLASS,
                          start_step=block.STEP_SOFT, iter_budget=OTHER_BUDGET)
    others.on_done.append(submit_other)
    submit_other()
    return bench, production, hard_codes, trace, running


async def fill_order(dut, seed):
    wall = time.monotonic()
    bench, production, hard_codes, trace, running = await cold_scene(dut, seed, 300_000, 0x6D)

    margin = start_bound(production, CANCEL)
    trials = FillOrder(bench, trace, production, hard_codes)
    plan = [(delay, lead) for _ in range(ROUNDS) for delay in DELAYS for lead in LEADS]
    number = 0
    while number < len(plan) or (trials.missing() and
                                 number < len(plan) + MORE_ROUNDS * len(DELAYS) * len(LEADS)):
        delay, lead = plan[number % len(plan)]
        await trials.run(number, delay, lead)
        number += 1
    running[0] = False

    missing = trials.missing()
    if missing:
        bench.error(f"not reached in {number} trials: {', '.join(missing)}")
    judged = trials.reached()
    for case in ("cancelled", "put back", "load done"):
        figures = [r["figure"] for r in judged if r["case"] == case]
        bench.log.info("%s: %d trials, starts %s cycles after eligibility", case, len(figures),
                       sorted(figures))
    for delay in DELAYS:
        for lead in LEADS:
            rows = trials.reached(delay, lead)
            bench.log.info("a = %d, lead %d: starts %s, E %s, host read end to first write %s",
                           delay, lead, [r["figure"] for r in rows], [r["own_e"] for r in rows],
                           [r["read_to_write"] for r in rows])
    bench.log.info("fill order: %d trials, %d in the scene, worst start %s cycles; margin "
                   "max(T_it, T_llr, T_ahead + T_fill) = max(%d, %d, %d) = %d; iterations "
                   "measured %s", number, len(judged),
                   max((r["figure"] for r in trials.records), default=None),
                   iteration_cycles(production), CANCEL + soft_attempt_cycles(production),
                   CANCEL + FIRST_OFFER + fill_cycles(production), margin,
                   sorted(set(bench.probes.iteration_lengths()))[:8])
    await bench.set_sched(masks=soft_masks(0xF, 0xF))
    await bench.finish()
    bench.log.info("%d cycles in %.0f s", bench.cycle, time.monotonic() - wall)


@cocotb.test()
async def test_host_fill_beside_waiting_background_fill(dut):
    """Just after a commit of every profile, twelve hard jobs alternating between two codes keep
    the fill bus busy while a background soft attempt opens its load on soft core 6, so the fill
    of its context waits. Soft core 7 runs a background job throughout and takes no host work. A
    host soft attempt released 200 or 30 cycles before the end of the background read, or 120
    cycles after it, is placed beside the background job while its fill request waits, and its
    launch either cancels the streaming load or finds the load done. The host fill must be
    requested with the first column of the host load, and the host job must start within
    B = E + max(T_it, T_llr, T_ahead + T_fill) of the soft pool's start bound and within 1,000
    cycles of becoming eligible, and the model decides every result."""
    await fill_order(dut, seed=731)


# the fill bus of kyl_top: lines 0 to 5 the hard cores, then two lines for each soft context
FILL_LINES = 10
# the request line of context 0 of soft core 6
FREED_LINE = 6
# soft core 7 allows class 3 only, so the background job J goes to soft core 6; then only soft
# core 7 takes host work, so the launch of host job H1 there cancels the streaming load of J; then
# only soft core 6 takes host work and no core takes class 2, so J waits while host job H2 is
# placed in the freed context
FREED_BACKGROUND = soft_masks(0x4, 0x8)
FREED_CANCEL = soft_masks(0x0, 0x9)
FREED_HOST = soft_masks(0x1, 0x8)
# the commit that lets H1 onto soft core 7, after the rise of the fill request of J, and the
# release of the read of H2 after the commit that lets soft core 6 take host work, in cycles
COMMIT_LEADS = (0, 80)
HOST_OFFSETS = (0, 120)
FREED_ROUNDS = 2
COMMIT_JITTER = 20
# The drop, the empty cache two cycles after the free and the first column of a load offered to a
# free context are given no exact cycle, so the testbench allows this many cycles for each.
DROP_SLACK = 4
OPEN_SLACK = 4
# a pause of the fill words longer than this, with no answer, shows the profile store idle
IDLE_GAP = 6


def lanes_of(handle, count):
    """Lanes of a packed port, each None while any of its bits is unknown."""
    if isinstance(handle, ArrayObject):
        return read_lanes(handle, count) or [None] * count
    text = str(handle.value)
    width = len(text) // count
    lanes = []
    for index in range(count):
        bits = text[len(text) - (index + 1) * width:len(text) - index * width]
        lanes.append(int(bits, 2) if set(bits) <= {"0", "1"} else None)
    return lanes


class FillBus:
    """The ten request lines of the fill bus at the profile store, every answer with its line and
    whether the host-first grant picked it, and the spans in which the store was idle. Lines 6 to
    9 must agree with the lines of the soft cores."""

    def __init__(self, bench, trace):
        self.bench = bench
        dut = bench.dut
        self.valid = child(dut, "fill_req_valid")
        self.ready = child(dut, "fill_req_ready")
        self.word = child(dut, "fill_req")
        for handle in (self.valid, self.ready):
            if len(handle) != FILL_LINES:
                raise BenchError(f"{handle._name} has {len(handle)} lines, the fill bus "
                                 f"{FILL_LINES}")
        self.trace = trace
        self.answers = []
        self.idle = []
        self.active = None
        self.mismatch = False
        bench.probes.cycle_hooks.append(self.sample)

    def sample(self, cycle):
        valid = [bit or 0 for bit in lanes_of(self.valid, FILL_LINES)]
        ready = [bit or 0 for bit in lanes_of(self.ready, FILL_LINES)]
        words = lanes_of(self.word, FILL_LINES)
        self.compare(valid)
        busy = read_bit(self.trace.fill[0]["fill_word_valid"])
        for line in range(FILL_LINES):
            if ready[line]:
                request = FILL_REQ.unpack(words[line] or 0)
                first = bool(valid[line] and request["soft_list"] and request["host"])
                self.answers.append((cycle, line, first))
                busy = 1
        if busy:
            if self.active is not None and cycle - self.active > IDLE_GAP:
                self.idle.append((self.active, cycle))
            self.active = cycle

    def compare(self, valid):
        if self.mismatch:
            return
        for core, handles in enumerate(self.trace.fill):
            lines = read_lanes(handles["fill_req_valid"], 2)
            base = FREED_LINE + 2 * core
            if lines is not None and lines != valid[base:base + 2]:
                self.mismatch = True
                self.bench.error(f"fill lines {base} and {base + 1} of the store show "
                                 f"{valid[base:base + 2]}, soft core {core} drives {lines}")

    def would_wait(self, line, since, until):
        """Whether a background request of a line that stood at cycle since would, had it stayed,
        still be unanswered at cycle until: the store was never idle, and no answer in between
        was the line's own or passed over it in the rotation from the line answered last."""
        now = self.bench.cycle
        idle = list(self.idle)
        if self.active is not None and now - self.active > IDLE_GAP:
            idle.append((self.active, now))
        if any(low < until and high > since for low, high in idle):
            return False
        last = next((granted for cycle, granted, _ in reversed(self.answers) if cycle < since),
                    None)
        for cycle, granted, first in self.answers:
            if not since <= cycle <= until:
                continue
            if granted == line:
                return False
            if not first:
                if last is None:
                    return False
                span = (granted - last) % FILL_LINES or FILL_LINES
                if 0 < (line - last) % FILL_LINES < span:
                    return False
            last = granted
        return True


class Offers:
    """The first cycle in which the LLR generator offered column 0 of each load, and the context
    that took it."""

    def __init__(self, bench, trace):
        self.trace = trace
        self.context = [child(soft_core_handle(bench.dut, core), "load_ctx") for core in range(2)]
        self.offers = []
        self.opened = []
        self.offering = [None, None]
        bench.probes.cycle_hooks.append(self.sample)

    def sample(self, cycle):
        load = self.trace.load
        valid = read_lanes(load["valid"], 2) or [0, 0]
        ready = read_lanes(load["ready"], 2) or [0, 0]
        for core in range(2):
            if not valid[core]:
                self.offering[core] = None
                continue
            if load["column"].value.to_unsigned() != 0:
                continue
            job = SOFT_LOAD.unpack(load["desc"].value.to_unsigned())["job"]
            if self.offering[core] != job:
                self.offering[core] = job
                self.offers.append((cycle, core, job))
            if ready[core]:
                self.opened.append((cycle, core, job, read_bit(self.context[core])))
                self.offering[core] = None

    def offer(self, job, after):
        return next((c for c, _, j in self.offers if j == job and c > after), None)

    def opened_in(self, job, after):
        return next(((c, core, ctx) for c, core, j, ctx in self.opened if j == job and c > after),
                    None)


class FreedContext(FillOrder):
    """After a commit of every profile, twelve hard jobs keep the fill bus busy while a
    background soft attempt J opens its load into context 0 of soft core 6, so the fill request of
    that context waits. The launch of host job H1 on soft core 7 cancels that load, which frees the
    context with its request unanswered, and host job H2 is placed there while that request, had
    it stayed, would still wait."""

    def __init__(self, bench, trace, production, hard_codes):
        super().__init__(bench, trace, production, hard_codes)
        self.bus = FillBus(bench, trace)
        self.offers = Offers(bench, trace)
        # the cancel of J's load and the load of H1 ahead of the load of H2
        self.margin = start_bound(production, CANCEL + soft_attempt_cycles(production))

    def rise_after(self, job, after):
        return next((cycle for cycle, level in self.bench.probes.edges.get(job, [])
                     if level and cycle > after), None)

    def background_request(self, job_launch, before):
        return next((r for r in self.trace.requests if r["core"] == 0 and r["line"] == 0 and
                     r["host"] == 0 and job_launch < r["rise"] <= before), None)

    async def run(self, number, lead, offset):
        bench = self.bench
        probes = bench.probes
        trace = self.trace
        hard, background = await self.open_trial(FREED_BACKGROUND)
        first_host, host = (self.submit_held(host_page(bench, self.production, die),
                                             profile=PRODUCTION, job_class=HOST_CLASS,
                                             start_step=block.STEP_SOFT, iter_budget=HOST_BUDGET)
                            for die in (HOST_DIE, SECOND_HOST_DIE))
        await bench.wait_for(lambda: all(held_sensings(bench, j) == 3
                                         for j in (background, first_host, host)) and
                             all(held_sensings(bench, j) == 1 for j in hard), 20_000,
                             "every sensing held")
        begun = bench.cycle

        # H1 waits eligible, since no core takes host work yet
        self.release([first_host])
        await bench.wait_for(lambda: self.rise_after(first_host, begun) is not None, 5_000,
                             f"host job {first_host} to become soft-eligible")

        # the hard reads first, so their fills hold the bus when the load of J opens
        hard_released = self.release(hard)
        self.release([background])
        await bench.wait_for(lambda: trace.launch_of(background, begun) is not None and
                             self.background_request(trace.launch_of(background, begun)[0],
                                                     bench.cycle) is not None, 10_000,
                             f"the fill request of background job {background}")
        await bench.cycles(lead + bench.rng.randint(0, COMMIT_JITTER))
        cancel_commit = bench.cycle
        await bench.set_sched(masks=FREED_CANCEL)
        await bench.wait_for(lambda: handbacks(bench, background, begun) or
                             trace.last_column(background, begun) is not None, 3_000,
                             f"the load of background job {background} to end")
        await bench.set_sched(masks=FREED_HOST)
        host_commit = bench.cycle
        if offset:
            await bench.cycles(offset)
        released = self.release([host])
        await bench.wait_for(lambda: host_start(bench, host, released) is not None, 10_000,
                             f"host job {host} to start on a soft core")
        start = host_start(bench, host, released)
        await bench.set_sched(masks=IDLE_MASKS)
        for job in [host, first_host, background] + hard:
            await bench.wait_job(job, 40_000)
        self.judge(number, lead, offset, begun, hard_released, cancel_commit, host_commit,
                   released, background, first_host, host, start)

    def judge(self, number, lead, offset, begun, hard_released, cancel_commit, host_commit,
              released, background, first_host, host, start):
        bench = self.bench
        probes = bench.probes
        trace = self.trace
        name = f"freed trial {number}"
        background_launch = trace.launch_of(background, begun)
        first_launch = trace.launch_of(first_host, cancel_commit)
        launch = trace.launch_of(host, released)
        if background_launch is None or first_launch is None or launch is None:
            bench.error(f"{name}: launches of background job {background} "
                        f"({background_launch}), host job {first_host} ({first_launch}) or host "
                        f"job {host} ({launch}) not seen")
            return
        cancels = handbacks(bench, background, begun)
        freed = next((entry[0] for entry in probes.transitions
                      if entry[1] == 0 and entry[2] == 0 and entry[4] == CTX_FREE and
                      entry[0] >= first_launch[0]), None)
        request = self.background_request(background_launch[0], first_launch[0])
        offered = self.offers.offer(host, launch[0])
        opened = self.offers.opened_in(host, launch[0])
        host_first = trace.first_column(host, launch[0])
        # the load of H2 starts once the load of H1 ahead of it has ended, and column 0 is picked
        # only while the context can take it, so its offer is due FIRST_OFFER cycles after that
        first_last = trace.last_column(first_host, first_launch[0])
        offer = max(launch[0], first_last or launch[0]) + FIRST_OFFER
        if freed is not None:
            offer = max(offer, freed + 2)
        again = trace.launch_of(background, cancels[0]) if cancels else None
        dispatched = probes.host_dispatches.get(host, (None, None))[0]
        asked = next((r["rise"] for r in trace.requests if r["core"] == 0 and r["line"] == 0 and
                      r["host"] == 1 and host_first is not None and r["rise"] >= host_first),
                     None)

        # the scene: J cancelled by the launch of H1 on soft core 7, its context freed with the
        # request unanswered, H2 in that context, and J not placed again before H2
        cancelled = bool(cancels) and first_launch[2] == 1 and \
            first_launch[0] <= cancels[0] <= first_launch[0] + CANCEL_WINDOW and \
            background_launch[2] == 0 and background_launch[3] == 0
        unanswered = request is not None and freed is not None and \
            (request["taken"] is None or request["taken"] > freed)
        placed = launch[2] == 0 and launch[3] == 0 and start["core"] == 0 and \
            (again is None or again[0] > launch[0]) and start["rise"] > host_commit
        ends = [c for c in (request["taken"], request.get("dropped"))
                if c is not None] if request else []
        ended = min(ends) if ends else None
        if request is None:
            stale = False
        elif request.get("dropped") is not None and request["dropped"] <= offer:
            stale = (request["taken"] is None or request["taken"] > offer) and \
                self.bus.would_wait(FREED_LINE, request["dropped"], offer)
        else:
            stale = request["taken"] is None or request["taken"] > offer
        reached = cancelled and unanswered and placed and stale

        failures = []
        if unanswered and cancelled and (ended is None or ended > freed + DROP_SLACK):
            failures.append(f"context 0 of soft core 6 was freed at cycle {freed} with the fill "
                            f"request of background job {background} (raised at "
                            f"{request['rise']}) unanswered, and the request ended at {ended}, "
                            f"not within {DROP_SLACK} cycles")
        if reached and (host_first is None or host_first > offer + OPEN_SLACK):
            failures.append(f"column 0 of the load of host job {host} was due at {offer}, "
                            f"{offer - freed} cycles after the free, and taken at {host_first}, "
                            f"not within {OPEN_SLACK} cycles")
        if reached and (asked is None or asked > host_first + REQUEST_SLACK):
            failures.append(f"the fill of host job {host} was requested at {asked}, not within "
                            f"{REQUEST_SLACK} cycles of its first column at {host_first}")
        if len(cancels) > 1:
            failures.append(f"background job {background} was handed back at cycles {cancels}, "
                            f"once at most expected")
        if start["core"] != 0:
            failures.append(f"host job {host} started on soft core 7, whose mask takes no host "
                            f"work when it becomes eligible")
        figure = start["start"] - start["rise"]
        own = launch[0] - start["rise"]
        bound = own + self.margin
        if figure > START_BOUND:
            failures.append(f"host job {host} started {figure} cycles after it became "
                            f"eligible, more than {START_BOUND}")
        if figure > bound:
            failures.append(f"host job {host} started {figure} cycles after it became "
                            f"eligible, more than B = E + max(T_it, T_llr, T_ahead + T_fill) = "
                            f"{own} + {self.margin} = {bound}")
        # one error a trial, to stay within the bench's error limit on a design that fails
        if failures:
            bench.error(f"{name}: " + "; ".join(failures))

        record = dict(number=number, lead=lead, offset=offset, reached=reached,
                      cancelled=cancelled, unanswered=unanswered, placed=placed, stale=stale,
                      background=background, first_host=first_host, host=host,
                      hard_released=hard_released, background_launch=background_launch[0],
                      background_first=trace.first_column(background, background_launch[0]),
                      request=(request["rise"], request["taken"], request.get("dropped"))
                      if request else None,
                      cancel_commit=cancel_commit, first_launch=first_launch[0],
                      first_core=first_launch[2], cancels=cancels, freed=freed,
                      host_commit=host_commit, host_released=released, rise=start["rise"],
                      dispatch=dispatched, launch=launch[0], launch_place=launch[2:4],
                      first_last=first_last, offer=offer, offered=offered, opened=opened, host_first=host_first, host_request=asked,
                      start=start["start"], again=again[0] if again else None,
                      stale_answer=request["taken"] if request else None,
                      figure=figure, own_e=own, bound=bound,
                      first_column_wait=host_first - offer if host_first and offer else None)
        self.records.append(record)
        bench.log.info("%s: %s", name, record)
        if not reached:
            bench.log.info("%s: the scene was not reached (cancel %s, freed with the request "
                           "unanswered %s, H2 placed there %s, request still waiting at the "
                           "offer %s)", name, cancelled, unanswered, placed, stale)


async def freed_context(dut, seed):
    wall = time.monotonic()
    bench, production, hard_codes, trace, running = await cold_scene(dut, seed, 200_000, 0x6E)

    trials = FreedContext(bench, trace, production, hard_codes)
    plan = [(lead, offset) for _ in range(FREED_ROUNDS) for lead in COMMIT_LEADS
            for offset in HOST_OFFSETS]
    for number, (lead, offset) in enumerate(plan):
        await trials.run(number, lead, offset)
    running[0] = False

    judged = [r for r in trials.records if r["reached"]]
    for lead in COMMIT_LEADS:
        if not any(r["lead"] == lead for r in judged):
            bench.error(f"no trial with the commit {lead} cycles after the fill request of J "
                        f"reached the scene")
    bench.log.info("freed context: %d trials, %d in the scene; starts %s cycles after "
                   "eligibility (E %s, B %s); column 0 taken %s cycles after it was due; worst "
                   "start %s, margin %d", len(trials.records), len(judged),
                   [r["figure"] for r in trials.records], [r["own_e"] for r in trials.records],
                   [r["bound"] for r in trials.records],
                   [r["first_column_wait"] for r in trials.records],
                   max((r["figure"] for r in trials.records), default=None), trials.margin)
    await bench.set_sched(masks=soft_masks(0xF, 0xF))
    await bench.finish()
    bench.log.info("%d cycles in %.0f s", bench.cycle, time.monotonic() - wall)


@cocotb.test()
async def test_host_in_context_freed_with_waiting_fill(dut):
    """Just after a commit of every profile, twelve hard jobs keep the fill bus busy while a
    background soft attempt J opens its load into context 0 of soft core 6, so the fill request of
    that context waits. The launch of a host soft attempt H1 on soft core 7 cancels that load, and
    a host soft attempt H2 is placed in the freed context while J, back in the table, is kept out
    by the class masks. The freed context must drop its request, the load of H2 must open within
    a few cycles of its offer and request its own fill with its first column, and H2 must start
    within B = E + max(T_it, T_llr, T_ahead + T_fill) of the soft pool's start bound and within
    1,000 cycles of becoming eligible, and the model decides every result."""
    await freed_context(dut, seed=733)
