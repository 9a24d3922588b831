import collections

import cocotb

from kyl_model import block, profile_gen
from kyl_model.block import (CLASS_HOST, DECODER_NONE, STATUS_ABORTED, STATUS_NAMES, STATUS_OK,
                             abort_cycle)
from kyl_model.nand import Fault

import codes
from bench import BenchError
from core_watch import NUM_HARD, Probes, bits
from pool_env import CTX_FREE, JOB_BITS, SoftBench, busy_page

# profile indices of the bench
TINY = 0
ONE_WORD = 1

# a code of 512 bits, whose codeword loads into a hard core as one word
ONE_WORD_CODE = dict(z=64, mb=4, nb=8, kb=4, user_bytes=20, meta_bytes=8)

# the cycles after a dispatch in which the election must hold a new host job of earlier deadline;
# reads end at the job table at most every second cycle, so the first new winner can come in the
# second cycle
SCENE_FIRST = 2
SCENE_CYCLES = 4
SCENES_PER_POOL = 6
FREED_SCENES_PER_POOL = 2
# a core or context counts as freed when it held work this many cycles before the dispatch
FREED_WITHIN = 64
HARD_STREAM = 48
SOFT_STREAM = 16
STREAM_DIE = 0
LATE_DEADLINE = 400_000
STREAM_DEADLINE = 60_000
# the host tree's latency from eligibility to its winner
TREE_CYCLES = 4
# from the pulse of a soft blocker's last but one iteration to the release of a stream, so that
# its context frees while the stream rises
SOFT_RELEASE_DELAY = 90

ABORTED_JOB = 17
ABORT_DELAYS = range(0, 40)
# offsets of the abort from the rise of the job's eligibility that every sweep must reach
ABORT_OFFSETS = range(0, 11)


def one_word_profile():
    return profile_gen.make_profile(
        "one_word", weights=[3] * ONE_WORD_CODE["kb"], seed=21,
        command="dv/tests/top_sched/test_sched_boundaries.py", **ONE_WORD_CODE,
        **codes.SMALL_DECODER)


class DispatchWatch:
    """Dispatches of both pools against the loads that show them. A hard core takes no second
    dispatch before the loader has started the load of the first (core_load_start), and a soft
    context none before it shows the first job or the generator hands that job back.

    The watch also counts the B1 scenes: a dispatch of a host job after which, in each of
    SCENE_CYCLES cycles from the SCENE_FIRST after it, the election holds a host job of earlier
    deadline that rose after the dispatched one and is not yet dispatched. A scene is freed when
    the dispatched core or context held work within FREED_WITHIN cycles before."""

    def __init__(self, bench):
        self.bench = bench
        self.probes = Probes(bench)
        self.soft = bool(bench.soft_cores)
        self.hard_open = {}
        self.soft_open = {}
        self.dispatches = []
        self.dispatch_cycle = {}
        self.rises = {"hard": [], "soft": []}
        self.eligible = {"hard": 0, "soft": 0}
        self.deadlines = {}
        self.waiting_scenes = []
        self.scenes = collections.Counter()
        self.freed_scenes = collections.Counter()
        self.busy_seen = {}
        self.loads = 0
        bench.on_submit.append(self.admitted)
        bench.on_cycle.append(self.sample)

    def admitted(self, sub, kind, job):
        if kind == "admitted":
            self.deadlines[sub["job"]] = (self.bench.cycle + sub["deadline"], job.host)
            self.dispatch_cycle.pop(sub["job"], None)

    def host(self, job):
        return self.deadlines.get(job, (0, False))[1]

    def earlier(self, job, than):
        difference = self.deadlines[job][0] - self.deadlines[than][0]
        return difference & 0xFFFFFFFF >= 1 << 31

    def sample(self, cycle):
        probes = self.probes
        for pool in ("hard", "soft") if self.soft else ("hard",):
            vector = probes(f"{pool}_eligible")
            for job in bits(vector & ~self.eligible[pool]):
                self.rises[pool].append((cycle, job))
            self.eligible[pool] = vector

        free = probes("core_free")
        for core in range(NUM_HARD):
            if not free >> core & 1:
                self.busy_seen[("hard", core)] = cycle
        for core in bits(probes("core_load_start")):
            if self.hard_open.pop(core, None) is None:
                self.bench.error(f"load start on hard core {core} with no dispatch waiting")
            self.loads += 1
        if probes("hard_dispatch_valid"):
            self.hard_dispatch(cycle, probes("hard_dispatch_job"), probes("hard_dispatch_core"))
        if self.soft:
            self.follow_contexts()
            if probes("soft_dispatch_valid"):
                self.soft_dispatch(cycle, probes("soft_dispatch_job"),
                                   probes("soft_dispatch_core"), probes("soft_dispatch_ctx"))
        self.judge_scenes(cycle)

    def hard_dispatch(self, cycle, job, core):
        self.dispatches.append((cycle, "hard", job, core, None))
        self.dispatch_cycle[job] = cycle
        if core >= NUM_HARD:
            self.bench.error(f"hard dispatch of job {job} to core {core}")
            return
        if core in self.hard_open:
            first, when = self.hard_open[core]
            self.bench.error(f"hard dispatch of job {job} to core {core}, whose dispatch of job "
                             f"{first} at cycle {when} has not started its load")
        self.hard_open[core] = (job, cycle)
        self.scene_candidate(cycle, "hard", job, ("hard", core))

    def follow_contexts(self):
        """Close the dispatches that a context shows or the generator hands back."""
        contexts = self.probes.contexts()
        for key, (state, _) in contexts.items():
            if state != CTX_FREE:
                self.busy_seen[("soft", key)] = self.bench.cycle
        for key, (job, _) in list(self.soft_open.items()):
            state, shown = contexts[key]
            if state != CTX_FREE and shown == job:
                del self.soft_open[key]
        if self.probes("llr_return_valid") and self.probes("llr_return_ready"):
            value = self.probes("llr_return")
            job = value >> (len(self.probes.handles["llr_return"].value) - JOB_BITS)
            for key in [k for k, (held, _) in self.soft_open.items() if held == job]:
                del self.soft_open[key]

    def soft_dispatch(self, cycle, job, core, ctx):
        self.dispatches.append((cycle, "soft", job, core, ctx))
        self.dispatch_cycle[job] = cycle
        key = (core, ctx)
        contexts = self.probes.contexts()
        state, shown = contexts.get(key, (None, None))
        if key in self.soft_open:
            first, when = self.soft_open[key]
            self.bench.error(f"soft dispatch of job {job} to core {core} context {ctx}, whose "
                             f"dispatch of job {first} at cycle {when} it does not show yet")
        elif state != CTX_FREE:
            self.bench.error(f"soft dispatch of job {job} to core {core} context {ctx}, which "
                             f"holds job {shown} in state {state}")
        self.soft_open[key] = (job, cycle)
        self.scene_candidate(cycle, "soft", job, ("soft", key))

    def scene_candidate(self, cycle, pool, job, place):
        if self.host(job):
            rise = max((c for c, other in self.rises[pool] if other == job), default=cycle)
            busy = self.busy_seen.get(place)
            freed = busy is not None and cycle - busy <= FREED_WITHIN
            self.waiting_scenes.append((cycle, pool, job, rise, freed))

    def judge_scenes(self, cycle):
        last = SCENE_FIRST + SCENE_CYCLES - 1
        while self.waiting_scenes and self.waiting_scenes[0][0] + last <= cycle:
            when, pool, job, rise, freed = self.waiting_scenes.pop(0)
            held = 0
            for offset in range(SCENE_FIRST, last + 1):
                seen = when + offset - TREE_CYCLES
                held += any(rise < c <= seen and self.host(other) and self.earlier(other, job)
                            and self.dispatch_cycle.get(other, cycle + 1) >= when + offset
                            for c, other in self.rises[pool])
            if held == SCENE_CYCLES:
                self.scenes[pool] += 1
                self.freed_scenes[pool] += int(freed)

    def dispatched(self, job, low, high):
        return [d for d in self.dispatches if d[2] == job and low <= d[0] <= high]

    def rise_of(self, pool, job, low, high):
        return next((c for c, other in self.rises[pool] if other == job and low <= c <= high),
                    None)

    def state(self):
        probes = self.probes
        return (f"hard_eligible {probes('hard_eligible'):#x}, core_free "
                f"{probes('core_free'):#x}, core_enabled {probes('core_enabled'):#x}, "
                f"dispatch_pending {probes('dispatch_pending'):#x}, dispatches not yet loaded "
                f"{self.hard_open} {self.soft_open}, soft contexts {probes.contexts()}")

    def report(self):
        self.bench.log.info(
            "dispatches: %d, hard loads started %d, B1 scenes %s, on a core or context freed "
            "just before %s", len(self.dispatches), self.loads, dict(self.scenes),
            dict(self.freed_scenes))


class Holder:
    """Packets held by page and sense index, released one page a cycle."""

    def __init__(self, bench):
        self.bench = bench
        self.held = {}
        self.base = bench.seq_model.fault_for
        bench.seq_model.fault_for = self.faults

    def faults(self, request):
        key = (request["die"], request["page"])
        found = list(self.base(request) or [])
        if request["sense_idx"] in self.held.get(key, ()):
            found.append(Fault("hold"))
        return found

    def hold(self, page, senses=(0,)):
        self.held[page] = set(senses)

    def ready(self, pages):
        waiting = collections.Counter((p.request["die"], p.request["page"])
                                      for p in self.bench.seq_model.held)
        return all(waiting[page] >= len(self.held.get(page, ())) for page in pages)

    def release(self, page):
        self.held.pop(page, None)
        self.bench.seq_model.release(
            lambda packet: (packet.request["die"], packet.request["page"]) == page)

    async def release_one_a_cycle(self, pages):
        for page in pages:
            self.release(page)
            await self.bench.cycles(1)


async def boundary_bench(dut, seed, max_cycles):
    bench = SoftBench(dut, seed=seed, max_cycles=max_cycles, cpl_ready=1.0, sub_gap=0.0,
                      sreq_ready=1.0, latency=(0, 0), axis_pause=0.0, axi_pause=0.0)
    await bench.start()
    bench.probes.iteration_limit = 400
    bench.profiles = {TINY: codes.get_profile("tiny"), ONE_WORD: one_word_profile()}
    await bench.setup(bench.profiles, epoch=0x5B)
    return bench, DispatchWatch(bench), Holder(bench)


def take_ids(bench, count):
    ids = [job for job in bench.free_ids() if job != ABORTED_JOB]
    if len(ids) < count:
        raise BenchError(f"{count} job ids wanted, {len(ids)} free")
    return ids[:count]


async def stream(bench, holder, count, soft, what):
    """count host jobs on the tiny code with their last packet held, to be released one a cycle
    with the deadline falling by 64 cycles from each to the next. Every page is on one channel,
    so that the packets end in the order of their release."""
    pages = []
    for number, job in enumerate(take_ids(bench, count)):
        page = bench.new_page(bench.profiles[TINY], die=STREAM_DIE)
        holder.hold(page, (2,) if soft else (0,))
        fields = dict(start_step=16, iter_budget=4) if soft else {}
        bench.submit(job, page, profile=TINY, job_class=CLASS_HOST,
                     deadline=STREAM_DEADLINE - 64 * number, **fields)
        pages.append(page)
    await bench.wait_for(lambda: holder.ready(pages), 20_000, f"the held packets of {what}")
    return pages


async def hard_rounds(bench, holder, rounds):
    """A stream of host jobs whose reads end one every second cycle with falling deadlines, more
    than both buffers of the six hard cores take, so that the cores free one at a time while
    new winners keep coming."""
    for number in range(rounds):
        pages = await stream(bench, holder, HARD_STREAM, False, f"hard stream {number}")
        await holder.release_one_a_cycle(pages)
        await bench.drain()


async def soft_rounds(bench, watch, holder, rounds):
    """A stream of host soft attempts with falling deadlines is held, then four host soft attempts
    that never converge, with budgets of 4 to 10, fill the four soft contexts. The stream is
    released SOFT_RELEASE_DELAY cycles after the last but one iteration of the shortest, so that
    its context frees while the stream rises."""
    tiny = bench.profiles[TINY]
    probes = bench.probes
    budgets = (4, 6, 8, 10)
    for number in range(rounds):
        pages = await stream(bench, holder, SOFT_STREAM, True, f"soft stream {number}")
        start = bench.cycle
        blockers = [bench.submit(job, busy_page(bench, tiny), profile=TINY, job_class=CLASS_HOST,
                                 deadline=LATE_DEADLINE, start_step=16, iter_budget=budget)
                    for job, budget in zip(take_ids(bench, len(budgets)), budgets)]
        first = blockers[0]["job"]

        def last_but_one():
            context = probes.context_of(first)
            return context is not None and context.iterations >= budgets[0] - 1
        await bench.wait_for(last_but_one, 20_000,
                             f"round {number}: the last but one iteration of job {first}")
        if not all(watch.dispatched(s["job"], start, bench.cycle) for s in blockers):
            bench.error(f"round {number}: the soft contexts were not all taken when job {first} "
                        f"began its last iteration")
        await bench.cycles(SOFT_RELEASE_DELAY)
        await holder.release_one_a_cycle(pages)
        await bench.drain()


@cocotb.test()
async def test_cores_freed_with_new_winners(dut):
    """B1. Hard cores and soft contexts free one at a time while host jobs of ever earlier
    deadline become eligible, so that the election holds a new winner in each cycle after a
    dispatch while the freed core or context may still show its old status. No core or context
    takes a second dispatch before its first load is seen, and every job completes once as the
    model decides."""
    bench, watch, holder = await boundary_bench(dut, 811, 400_000)
    await hard_rounds(bench, holder, rounds=8)
    watch.report()
    await soft_rounds(bench, watch, holder, rounds=10)
    await bench.finish()
    watch.report()
    for pool in ("hard", "soft"):
        if watch.scenes[pool] < SCENES_PER_POOL or \
                watch.freed_scenes[pool] < FREED_SCENES_PER_POOL:
            bench.error(f"{watch.scenes[pool]} B1 scenes on the {pool} pool, "
                        f"{watch.freed_scenes[pool]} of them on a core or context just freed; at "
                        f"least {SCENES_PER_POOL} and {FREED_SCENES_PER_POOL} wanted")
    bench.assert_clean()


@cocotb.test()
async def test_one_word_codewords(dut):
    """Host jobs of a code of 512 bits, one at a time, so that each loads as one word into a hard
    core with both buffers free. Every job is dispatched and completes."""
    bench, watch, holder = await boundary_bench(dut, 813, 60_000)
    for job in range(2 * NUM_HARD + 2):
        sub = bench.submit(job, bench.new_page(bench.profiles[ONE_WORD]), profile=ONE_WORD,
                           job_class=CLASS_HOST)
        start = bench.cycle
        while not sub.get("completed"):
            if bench.cycle - start > 4_000:
                bench.error(f"job {job}, the {job + 1}th one-word codeword, not complete after "
                            f"4,000 cycles: {watch.state()}")
                raise BenchError("\n".join(bench.errors))
            await bench.cycles(1)
    await bench.finish()
    bench.assert_clean()


async def abort_sweep(bench, watch, holder, soft):
    """One job at a time, its read released and an ABORT written after a delay that moves one
    cycle a trial across its election; its id is submitted again in the cycle after its
    completion is seen. Returns the abort's offsets from the rise of the job's eligibility, by
    outcome."""
    pool = "soft" if soft else "hard"
    code = bench.profiles[TINY]
    fields = dict(profile=TINY, job_class=CLASS_HOST)
    if soft:
        fields.update(start_step=16, iter_budget=4)
    offsets = collections.defaultdict(set)
    for delay in ABORT_DELAYS:
        page = bench.new_page(code)
        holder.hold(page, (0, 1, 2) if soft else (0,))
        first = bench.submit(ABORTED_JOB, page, **fields)
        again = []
        holders = []

        def resubmit(job, record):
            if job.sub is first and not again:
                holders.append(bench.probes.context_of(ABORTED_JOB))
                again.append(bench.submit(ABORTED_JOB, bench.new_page(code), urgent=True,
                                          **fields))
        bench.on_completion.append(resubmit)
        await bench.wait_for(lambda: holder.ready([page]), 5_000, "the job's held packets")

        released = bench.cycle
        holder.release(page)
        await bench.cycles(delay)
        access = await bench.write(block.REG_ABORT, ABORTED_JOB)
        await bench.wait_for(lambda: again and again[0].get("completed"), 20_000,
                             f"delay {delay}: both jobs of id {ABORTED_JOB} to complete")
        bench.on_completion.remove(resubmit)

        job = next(j for j in bench.admitted if j.sub is first)
        status = job.completion["status"]
        dispatches = watch.dispatched(ABORTED_JOB, released, job.complete_cycle)
        rise = watch.rise_of(pool, ABORTED_JOB, released, job.complete_cycle)
        aborted_at = abort_cycle(access["cycle"]) if access and not access["slverr"] else None
        offset = None if aborted_at is None or rise is None else aborted_at - rise
        name = STATUS_NAMES.get(status, status)
        where = f"{pool} pool, delay {delay}, abort offset {offset}"
        if dispatches and status != STATUS_OK and not (soft and status == STATUS_ABORTED):
            bench.error(f"{where}: the dispatch at cycle {dispatches[0][0]} stands, yet the job "
                        f"completed {name}")
        if holders and holders[0] is not None:
            bench.error(f"{where}: completed {name} while {holders[0]} holds it")
        if not dispatches and aborted_at is not None and status != STATUS_ABORTED:
            bench.error(f"{where}: never dispatched, yet the job completed {name}")
        if not dispatches and status == STATUS_ABORTED and \
                job.completion["decoder"] != DECODER_NONE:
            bench.error(f"{where}: never dispatched, yet the record names decoder "
                        f"{job.completion['decoder']}")
        # the model decodes a read when it arrives, but no core took a job never dispatched
        record = job.steps[-1] if job.steps else None
        if not dispatches and record is not None and record.decode is not None:
            for end in (0, 1):
                bench.model.counters["hard_decodes"][end] -= 1
        if aborted_at is None:
            outcome = "abort refused"
        elif rise is None:
            outcome = "aborted before eligibility"
        elif dispatches:
            outcome = "dispatch stood"
        else:
            outcome = "aborted while eligible"
        offsets[outcome].add(offset)
        bench.log.info("%s: %s, dispatch %s, eligible at %s, abort at %s, first job %s",
                       where, outcome, dispatches[0][0] if dispatches else None, rise, aborted_at,
                       name)
    return offsets


@cocotb.test()
async def test_abort_around_election(dut):
    """B2. ABORT written in every cycle offset around a job's election on both pools, with the id
    submitted again as soon as its completion is seen. One completion per job; a dispatch made
    stands and the job completes at the end of that step, a job never dispatched completes
    aborted with no decode, and the new job's record and data are its own."""
    bench, watch, holder = await boundary_bench(dut, 812, 200_000)
    for soft in (False, True):
        offsets = await abort_sweep(bench, watch, holder, soft)
        pool = "soft" if soft else "hard"
        bench.log.info("%s pool abort offsets: %s", pool,
                       {k: sorted(v) for k, v in offsets.items()})
        reached = offsets["dispatch stood"] | offsets["aborted while eligible"]
        missing = [k for k in ABORT_OFFSETS if k not in reached]
        if missing:
            bench.error(f"{pool} pool: no abort at offsets {missing} from the job's eligibility")
        for outcome in ("aborted before eligibility", "aborted while eligible", "dispatch stood"):
            if not offsets[outcome]:
                bench.error(f"{pool} pool: no trial ended as {outcome}")
    await bench.finish()
    watch.report()
    bench.assert_clean()
