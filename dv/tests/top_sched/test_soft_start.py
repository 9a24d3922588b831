import os

import cocotb

from kyl_model import block

import codes
from sched_env import Traffic, sched_word0
from pool_env import (CTX_FREE, CTX_LOADED, CTX_LOADING, CTX_RUNNING, FILL_BOUND, HOLDING,
                      START_BOUND, SoftBench, busy_page, escalating_page, median, sweep_variant)

LONG = os.environ.get("KYL_LONG") == "1"

BACKGROUND_BUDGET = 30
BACKGROUND_LIVE = 10
BACKGROUND_PROFILE = 0
HOST_PROFILE = 1
HOST_DIE = 9
# a small window, so that one host job at a share of 255 turns a credit at its lower limit positive
WINDOW = 2

# first guesses, replaced by the medians of what the run measures
ITERATION_GUESS = 659
LATENCY_GUESS = 450
LOAD_GAP_GUESS = 660
HOLD_GUESS = 16

# the shares alternate below and above 128, so the table swaps cross it both ways
FILLERS = [("random", 64), ("random", 192), ("cold", 64), ("random", 128), ("random", 255),
           ("credit", 255), ("pair", 64), ("credit", 128), ("random", 192)]
PHASES = ("credit", "llr_busy", "count_pass", "cold", "pair")
SHARES = (64, 128, 192, 255)
# a share whose core target of 128 empties a core credit in two background iterations
DRAIN_SHARE = 64


class Trials:
    """Escalated host jobs, one at a time, each released at a chosen phase of the background
    work on both soft cores."""

    def __init__(self, bench, host_code, soft_code):
        self.bench = bench
        self.host_code = host_code
        self.soft_code = soft_code
        self.hosts = Traffic(bench, ids=range(100, 128))
        self.latencies = []
        self.load_gaps = []
        self.holds = []
        self.records = []
        self.share = 64
        self.pending_llr = False
        self.filler = 0
        self.hits = {phase: 0 for phase in PHASES}
        self.share_hits = {share: 0 for share in SHARES}
        self.swaps = []
        self.lowered = 0
        bench.probes.listeners.append(self.watch)
        self.count_pass_starts = {}
        self.loads_after_count_pass = {}
        self.prepared = None
        self.prepared_at = 0

    # estimates
    @property
    def iteration(self):
        return int(median(self.bench.probes.iteration_lengths(), ITERATION_GUESS))

    @property
    def latency(self):
        """Release to eligibility with the hard core's cache warm; a cold one adds its fill."""
        return int(median(self.latencies, LATENCY_GUESS))

    @property
    def hold(self):
        """Submission of a host job to the request for its data."""
        return int(median(self.holds, HOLD_GUESS))

    @property
    def load_gap(self):
        return int(median(self.load_gaps, LOAD_GAP_GUESS))

    def watch(self, kind, cycle, context):
        """Note where each background count pass begins and how long until the next background
        load on that core."""
        if kind == "iteration" and not context.host and context.iterations == BACKGROUND_BUDGET:
            self.count_pass_starts[context.core] = cycle
        if kind == "state" and context.state == CTX_RUNNING and not context.host and \
                context.iterations == BACKGROUND_BUDGET:
            self.count_pass_starts[context.core] = cycle
        if kind == "state" and context.state == CTX_LOADING:
            begun = self.count_pass_starts.get(context.core)
            if begun is not None and cycle - begun < 3000:
                self.loads_after_count_pass[context.core, context.ctx] = cycle - begun
        if kind == "state" and context.state == CTX_LOADED:
            # ctx_host names a new load only from here on, and host loads are left out
            gap = self.loads_after_count_pass.pop((context.core, context.ctx), None)
            if gap is not None and not context.host:
                self.load_gaps.append(gap)
                self.count_pass_starts.pop(context.core, None)

    def background_contexts(self):
        """Background contexts that a host job can preempt: with a positive credit those of
        protected cores whose core credit is still positive are left out, because the host job
        goes to another core."""
        probes = self.bench.probes
        return [c for core in probes.contexts for c in core
                if c.state in HOLDING and not c.host and self.rank(c.core) != 3]

    def rank(self, core):
        """Placement rank of a soft core for a host job placed now, from Kyllini-LDPC soft pool,
        section Placement, with rank 3 wherever the core credit may be positive."""
        probes = self.bench.probes
        contexts = probes.contexts[core]
        background = [c for c in contexts if c.state != CTX_FREE and not c.host]
        running = next((c for c in contexts if c.state == CTX_RUNNING), None)
        if running is None:
            next_credit = (probes.credit.core_low[core], probes.credit.core_high[core])
        else:
            next_credit = probes.credit.next_core_credit(core, bool(running.host))
        protected = probes.credit.low > 0 and probes.credit.is_protected(core)
        return block.host_rank(all(c.state == CTX_FREE for c in contexts), bool(background),
                               protected, next_credit[1])

    def host_core(self):
        """The soft core that a host job placed now would go to, the lower number on a tie."""
        probes = self.bench.probes
        ranks = [(self.rank(core), core) for core, contexts in enumerate(probes.contexts)
                 if any(c.state == CTX_FREE for c in contexts)]
        return min(ranks)[1] if ranks else None

    def bound_places(self):
        """Soft cores where a host job placed now starts within the bound (Kyllini-LDPC soft
        pool, section Start bound):
        a free context and no host work, and either a pool credit that cannot be positive, so no
        core is protected, or a core credit low enough that D' is at or below 0 after a pass of
        either kind at the trial's share. A free core is not enough while the credit can be
        positive, because a background job takes it first and brings the core's credit along."""
        probes = self.bench.probes
        target = block.core_target(self.share)
        places = 0
        for core, contexts in enumerate(probes.contexts):
            if not any(c.state == CTX_FREE for c in contexts):
                continue
            if any(c.state != CTX_FREE and c.host for c in contexts):
                continue
            if probes.credit.high <= 0 or probes.credit.core_high[core] + target <= 0:
                places += 1
        return places

    async def wait_places(self, count):
        """Wait for the start bound's condition on host demand. When the cores' credits hold it
        off past a few iterations, the share is lowered to DRAIN_SHARE, where each background
        iteration takes more from the core credit, and set back once the condition holds."""
        bench = self.bench
        start = bench.cycle
        while self.bound_places() < count and bench.cycle - start < 4 * self.iteration:
            await bench.cycles(8)
        if self.bound_places() >= count:
            return
        await bench.set_sched(word0=sched_word0(soft_share=DRAIN_SHARE, credit_window=WINDOW))
        self.swaps.append((bench.apb_commit_cycles[-1], self.share, DRAIN_SHARE))
        self.lowered += 1
        await bench.wait_for(lambda: self.bound_places() >= count, 40 * self.iteration,
                             f"{count} soft cores where a host job starts within the bound")
        await bench.set_sched(word0=sched_word0(soft_share=self.share, credit_window=WINDOW))
        self.swaps.append((bench.apb_commit_cycles[-1], DRAIN_SHARE, self.share))

    def last_iteration_lead(self):
        """The running background context beside which the next host job would be placed,
        when it is within six iterations of its count pass."""
        core = self.host_core()
        return next((c for c in self.background_contexts()
                     if c.core == core and c.state == CTX_RUNNING and
                     BACKGROUND_BUDGET - 6 <= c.iterations < BACKGROUND_BUDGET), None)

    def count_pass_window(self, lead):
        """Release cycles that make the host job eligible within the last iteration of lead,
        32 cycles clear of either end."""
        iteration = self.iteration
        # a context that resumed after its last pulse counts its iteration from the resume
        last = max(lead.iteration_cycles[-1:] + [lead.since])
        last += (BACKGROUND_BUDGET - 1 - lead.iterations) * iteration
        return last + 32 - self.latency, last + iteration - 32 - self.latency

    # phases
    def next_phase(self):
        if self.pending_llr:
            self.pending_llr = False
            return "llr_busy", self.share
        lead = self.last_iteration_lead()
        if lead is not None and self.count_pass_window(lead)[1] > self.bench.cycle + self.hold:
            self.pending_llr = True
            return "count_pass", self.share
        phase = FILLERS[self.filler % len(FILLERS)]
        self.filler += 1
        return phase

    async def release_at(self, cycle):
        if cycle > self.bench.cycle:
            await self.bench.cycles(cycle - self.bench.cycle)

    async def trigger(self, phase):
        bench = self.bench
        rng = bench.rng
        iteration = self.iteration
        if phase == "count_pass":
            # the aim is drawn again whenever the core that the placement rules pick, or its
            # background job, changes before the release
            start = bench.cycle
            aim = None
            while aim is None or aim[1] > bench.cycle:
                lead = self.last_iteration_lead()
                if lead is None:
                    aim = None
                else:
                    earliest, latest = self.count_pass_window(lead)
                    key = (lead.core, lead.job)
                    if aim is None or aim[0] != key or not earliest <= aim[1] <= latest:
                        aim = (key, rng.randint(max(earliest, bench.cycle), latest)) \
                            if latest >= bench.cycle else None
                if bench.cycle - start > 40 * iteration:
                    bench.error("no background job reached its last iteration on the soft core "
                                "that a host job would be placed on")
                    return
                if aim is None or aim[1] > bench.cycle:
                    await bench.cycles(8 if aim is None else min(8, aim[1] - bench.cycle))
            bench.log.info("count pass aimed at background job %d on soft core %d", aim[0][1],
                           aim[0][0])
        elif phase == "llr_busy":
            # a count pass that begins after this host job was held, usually the one that the
            # host job of the count-pass trial put off
            armed = self.prepared_at
            start = bench.cycle

            def fresh():
                return [c for c in self.count_pass_starts.values() if c >= armed]
            while not fresh():
                if bench.cycle - start > 40 * iteration:
                    bench.error("no background count pass began")
                    return
                await bench.cycles(4)
            begun = max(fresh())
            await self.release_at(begun + self.load_gap + rng.randint(40, 160) - self.latency)
        else:
            await bench.cycles(rng.randint(0, 2 * iteration))

    def classify(self, phase, start):
        """The conditions in force when the host job became eligible and was placed."""
        probes = self.bench.probes
        rise = start["rise"]
        found = set()
        if phase == "cold":
            found.add("cold")
        if probes.credit.at(rise)[0] > 0 and probes.protected_at(rise) is not None:
            found.add("credit")
        for core in probes.contexts:
            for context in core:
                state, job, host = context.at(rise)
                if state == CTX_LOADING and not host:
                    found.add("llr_busy")
        placed = probes.contexts[start["core"]]
        for context in placed:
            state, job, host = context.at(start["start"] - 1)
            if host or state not in HOLDING:
                continue
            done = sum(1 for cycle, core, ctx, j, _ in probes.iterations
                       if core == context.core and ctx == context.ctx and j == job and
                       cycle <= start["start"] and cycle >= self.loaded_since(context, job))
            if done >= BACKGROUND_BUDGET:
                found.add("count_pass")
        return found

    def check_protected(self, number, start):
        """A host job that waited past a preemption point beside a background job was placed
        beside the protected context, which must not happen while the other core has a free
        context."""
        probes = self.bench.probes
        if start["start"] - start["rise"] <= self.iteration + FILL_BOUND + 64:
            return
        other = 1 - start["core"]
        free_all_along = all(any(c.at(cycle)[0] == CTX_FREE for c in probes.contexts[other])
                             for cycle in range(start["rise"], start["start"], 8))
        if free_all_along:
            self.bench.error(f"trial {number}: host job {start['job']} placed beside the "
                             f"protected background job on soft core {start['core']} while soft "
                             f"core {other} had a free context")

    @staticmethod
    def loaded_since(context, job):
        since = 0
        previous = None
        for cycle, state, j, _ in context.log:
            if j == job and state == CTX_LOADING and previous != (CTX_LOADING, j):
                since = cycle
            previous = (state, j)
        return since

    async def hold_host(self, die=HOST_DIE):
        bench = self.bench
        page = escalating_page(bench, self.host_code, self.soft_code, 0.0005, 1, die=die)
        bench.hold(page)
        submitted = bench.cycle
        job = self.hosts.submit(page, profile=HOST_PROFILE, job_class=0, iter_budget=4)
        await bench.wait_for(lambda: any(p.request["job"] == job for p in bench.seq_model.held),
                             5_000, f"host job {job} to request its data")
        self.holds.append(bench.cycle - submitted)
        return page, job

    async def run_one(self, number):
        bench = self.bench
        phase, share = self.next_phase()
        if share != self.share:
            await bench.set_sched(word0=sched_word0(soft_share=share, credit_window=WINDOW))
            self.swaps.append((bench.apb_commit_cycles[-1], self.share, share))
            self.share = share
        if phase in ("cold", "pair"):
            # the host jobs bind to a new generation, so no core holds their schedule caches
            await bench.write(block.REG_COMMIT, HOST_PROFILE)
        if self.prepared is not None:
            held = [self.prepared]
            self.prepared = None
        elif phase == "pair":
            held = [await self.hold_host(HOST_DIE), await self.hold_host(HOST_DIE + 1)]
        else:
            held = [await self.hold_host()]
        if phase == "pair":
            # two host jobs at once meet the bound only while no background job is protected
            await bench.wait_for(lambda: bench.probes.credit.high <= 0, 60 * self.iteration,
                                 "the credit to fall to zero")
        await self.wait_places(len(held))
        await self.trigger(phase)
        released = bench.cycle
        bench.release_pages([page for page, _ in held])

        def started(job):
            return next((s for s in bench.probes.host_starts()
                         if s["job"] == job and s["rise"] >= released), None)
        for _, job in held:
            await bench.wait_for(lambda: started(job) is not None, 20_000,
                                 f"host job {job} to start on a soft core")
        for _, job in held:
            start = started(job)
            if phase not in ("cold", "pair"):
                self.latencies.append(start["rise"] - released)
            found = self.classify(phase, start)
            if phase == "pair":
                found.add("pair")
            for name in found:
                self.hits[name] = self.hits.get(name, 0) + 1
            self.share_hits[share] = self.share_hits.get(share, 0) + 1
            figure = start["start"] - start["rise"]
            self.records.append((number, phase, sorted(found), figure, start["core"], share))
            bench.log.info("trial %d (%s, share %d): job %d released at %d, eligible at %d, "
                           "running on soft core %d at %d, %d cycles; conditions %s", number,
                           phase, share, job, released, start["rise"], start["core"],
                           start["start"], figure, ", ".join(sorted(found)) or "none")
            if figure > START_BOUND:
                bench.error(f"trial {number} ({phase}): host job {job} started {figure} cycles "
                            f"after it became eligible, bound {START_BOUND}")
            self.check_protected(number, start)
        if phase == "pair" and len({started(job)["core"] for _, job in held}) != 2:
            bench.error(f"trial {number}: two host jobs eligible at once went to one soft core")
        if self.pending_llr:
            # the next host job waits held for the count pass that this one puts off
            self.prepared = await self.hold_host()
            self.prepared_at = bench.cycle
        for _, job in held:
            await bench.wait_job(job, 40_000)
        await bench.cycles(bench.rng.randint(0, 200))


async def escalated_start(dut, trials, least_hits, seed, max_cycles):
    bench = SoftBench(dut, seed=seed, max_cycles=max_cycles, cpl_ready=1.0, sreq_ready=1.0,
                      latency=(0, 4), axis_pause=0.0, sub_gap=0.0)
    await bench.start()
    production = codes.get_profile("production")
    host_code = sweep_variant(production, 1)
    await bench.setup({BACKGROUND_PROFILE: production, HOST_PROFILE: host_code}, epoch=0x3C)
    # both banks of the host profile hold the code, so a commit alone makes the caches cold
    await bench.load_profile(HOST_PROFILE, host_code, commit=False)
    await bench.set_sched(word0=sched_word0(soft_share=64, credit_window=WINDOW))

    # background soft attempts that never converge, on three channels
    pages = [busy_page(bench, production, die=die) for die in (0, 1, 2)]
    background = Traffic(bench, ids=range(0, 100))
    running = [True]

    def submit_background(*_):
        if running[0]:
            background.submit(bench.rng.choice(pages), profile=BACKGROUND_PROFILE,
                              job_class=bench.rng.choice([2, 3]), start_step=16,
                              iter_budget=BACKGROUND_BUDGET)
    background.on_done.append(submit_background)
    for _ in range(BACKGROUND_LIVE):
        submit_background()
    await bench.wait_for(lambda: sum(1 for core in bench.probes.contexts for c in core
                                     if c.state == CTX_RUNNING and not c.host) == 2,
                         20_000, "background jobs running on both soft cores")

    runner = Trials(bench, host_code, production)
    number = 0
    while number < trials or (min(list(runner.hits.values()) + list(runner.share_hits.values()))
                              < least_hits and number < 2 * trials):
        await runner.run_one(number)
        number += 1
    running[0] = False

    figures = [record[3] for record in runner.records]
    worst = max(figures)
    worst_record = runner.records[figures.index(worst)]
    bench.log.info("escalated host start: worst %d cycles over %d trials (trial %d, %s), bound "
                   "%d; conditions reached %s; iteration %d, eligible latency %d, count pass to "
                   "next background load %d, hold %d", worst, len(figures), worst_record[0],
                   worst_record[1], START_BOUND, runner.hits, runner.iteration, runner.latency,
                   runner.load_gap, runner.hold)
    bench.probes.dump("escalated_host_start")
    if figures:
        bench.cover["escalated host start on the production profile"] += 1
    for phase, hits in runner.hits.items():
        if hits:
            bench.cover[f"escalated host start at phase {phase}"] += 1
    missing = [phase for phase, hits in runner.hits.items() if hits < least_hits]
    if missing:
        bench.error(f"conditions reached fewer than {least_hits} times in {len(figures)} trials: "
                    f"{missing} ({runner.hits})")
    for share in SHARES:
        worst_at = [r[3] for r in runner.records if r[5] == share]
        bench.log.info("share %d: %d starts, worst %s cycles", share, len(worst_at),
                       max(worst_at, default=None))
        if len(worst_at) < least_hits:
            bench.error(f"share {share} reached by {len(worst_at)} starts, at least {least_hits}")
    up = [swap for swap in runner.swaps if swap[1] <= 128 < swap[2]]
    down = [swap for swap in runner.swaps if swap[2] <= 128 < swap[1]]
    bench.log.info("scheduling-table swaps of the share under traffic: %s; the share was lowered "
                   "%d times to meet the start bound's condition",
                   [(cycle, old, new) for cycle, old, new in runner.swaps], runner.lowered)
    if not up or not down:
        bench.error(f"the share swaps crossed 128 upward {len(up)} and downward {len(down)} "
                    f"times, at least once each")
    bench.log.info("preemption points %s", bench.probes.choice_summary())
    cancels = len(bench.probes.cancelled_loads)
    bench.log.info("%d background loads cancelled, %d suspensions, %d soft decodes in the "
                   "model", cancels, bench.probes.suspensions, len(bench.soft_decodes()))
    bench.check_budgets(BACKGROUND_BUDGET)
    await bench.wait_for(lambda: any(job.sub["job_class"] != 0 for _, job in bench.completions),
                         60_000, "a background completion to compare with the model")
    # the background jobs still in flight are left to the reset of the next test
    bench.assert_clean()


@cocotb.test()
async def test_escalated_host_start(dut):
    """An escalated host job starts within 1,000 cycles of becoming eligible while both soft
    cores run 30-iteration background jobs and more wait, over released phases that include a
    positive credit, a background load in the LLR generator, a background job at its last
    iteration, cold schedule caches after a bank swap, and two such host jobs at once with cold
    caches."""
    if LONG:
        await escalated_start(dut, trials=54, least_hits=3, seed=611, max_cycles=600_000)
    else:
        await escalated_start(dut, trials=8, least_hits=1, seed=612, max_cycles=120_000)
