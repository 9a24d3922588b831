import statistics
import time

import cocotb

from kyl_model import block
from kyl_model.nand import Fault

import codes
from kyl_bench import FILL_REQ, FILL_WORD, SOFT_LAUNCH, SOFT_LOAD
from sched_env import Traffic, sched_word0
from pool_env import (CTX_FREE, CTX_LOADING, CTX_RUNNING, SOFT_CORE_BASE, START_BOUND, SoftBench,
                      busy_page, child, read_bit, read_lanes, soft_core_handle, sweep_variant)
from aging import CANCEL, fill_cycles, iteration_cycles, soft_attempt_cycles
from test_soft_starvation import soft_attempt_page

PRODUCTION = 0
# the hard jobs of the fill test alternate between two codes, so that every one misses the
# schedule cache of its hard core
SECOND = 1
KEPT_CLASS = 2
OTHER_CLASS = 3
HARD_CLASS = 1
HARD_JOBS = 12
HOST_BUDGET = 2
KEPT_BUDGET = 3
OTHER_BUDGET = 30
SHARE = 64
WINDOW = 16


def soft_masks(core0, core1):
    return [0xF] * SOFT_CORE_BASE + [core0, core1]


# soft core 1 takes class 3 only throughout the test of the start
MASKS_BACKGROUND = soft_masks(0x4, 0x8)
MASKS_HOST = soft_masks(0x1, 0x8)
MASKS_BOTH = soft_masks(0x5, 0x8)
# the fill test lets host work onto soft core 1 only once the background load streams
FILL_BACKGROUND = soft_masks(0x4, 0x0)
FILL_BOTH = soft_masks(0x5, 0x1)

# first guesses, replaced by what the run measures
RELEASE_GUESS = 240
COMMIT_GUESS = 16
LAUNCH_GUESS = 8

# launch of the host job after the start of the kept load, by thirds of the load
PHASES = (("early", 0, 80), ("middle", 80, 160), ("late", 160, 1_000))
AIMS = (15, 120, 200, 40, 140, 215)
LEAST_PER_PHASE = 1
MORE_TRIALS = 4

# a soft attempt offers its first column 10 cycles after its launch (Kyllini-LDPC LLR generator,
# section Pipeline), and a host load that must first cancel a background load takes up to 6 more
FIRST_OFFER = 10
FIRST_COLUMN = FIRST_OFFER + CANCEL
# launch of the host job after the end of the host load ahead of the kept load
FILL_AIMS = (20, 300, 700)


class PoolTrace:
    """Launches at the LLR generator, the first and last columns of each load, the cancel pulses
    and the schedule-cache fills of the soft cores, from the nets that Kyllini-LDPC units names
    between the job table, the generator and the soft cores. A soft core requests its fills on
    one line per context, and each request is kept with its line, its host bit and the cycle in
    which the line took it. A line may drop its request unanswered only when its context is freed
    (Kyllini-LDPC configuration path, section Fill bus), and an answer in the first two cycles in
    which it is low belongs to the dropped request."""

    def __init__(self, bench):
        dut = bench.dut
        self.bench = bench
        self.launch = {name: child(dut, f"soft_launch{name}")
                       for name in ("_valid", "_ready", "")}
        self.load = {name: child(dut, f"soft_load_{name}")
                     for name in ("valid", "ready", "column", "last", "desc")}
        self.fill = []
        for index in range(2):
            core = soft_core_handle(dut, index)
            self.fill.append({name: child(core, name) for name in
                              ("fill_req_valid", "fill_req_ready", "fill_req", "fill_word_valid",
                               "fill_word", "cancel_valid")})
        self.lines = [len(handles["fill_req_valid"]) for handles in self.fill]
        self.launches = []
        self.columns = []
        self.fills = []
        self.requests = []
        self.cancels = []
        self.asking = [[None] * lines for lines in self.lines]
        self.dropping = [[None] * lines for lines in self.lines]
        self.drops = []
        bench.probes.cycle_hooks.append(self.sample)

    def sample(self, cycle):
        if read_bit(self.launch["_valid"]) and read_bit(self.launch["_ready"]):
            fields = SOFT_LAUNCH.unpack(self.launch[""].value.to_unsigned())
            self.launches.append((cycle, fields["job"], fields["core"], fields["ctx"],
                                  fields["host"]))
        valid = read_lanes(self.load["valid"], 2) or [0, 0]
        ready = read_lanes(self.load["ready"], 2) or [0, 0]
        for core in range(2):
            if valid[core] and ready[core]:
                column = self.load["column"].value.to_unsigned()
                last = read_bit(self.load["last"])
                if column == 0 or last:
                    job = SOFT_LOAD.unpack(self.load["desc"].value.to_unsigned())["job"]
                    self.columns.append((cycle, core, job, column, last))
        for core, handles in enumerate(self.fill):
            self.sample_lines(cycle, core, handles)
            if read_bit(handles["fill_word_valid"]):
                word = FILL_WORD.unpack(handles["fill_word"].value.to_unsigned())
                if word["dest"] == SOFT_CORE_BASE + core and word["last"]:
                    self.fills.append((cycle, core, "end", None, None))
            if read_bit(handles["cancel_valid"]):
                self.cancels.append((cycle, core))

    def sample_lines(self, cycle, core, handles):
        lines = self.lines[core]
        valid = read_lanes(handles["fill_req_valid"], lines) or [0] * lines
        ready = read_lanes(handles["fill_req_ready"], lines) or [0] * lines
        words = read_lanes(handles["fill_req"], lines)
        for line in range(lines):
            request = self.asking[core][line]
            if valid[line] and request is None:
                host = FILL_REQ.unpack(words[line])["host"] if words is not None else None
                request = dict(core=core, line=line, host=host, rise=cycle, taken=None)
                self.requests.append(request)
                self.asking[core][line] = request
                self.fills.append((cycle, core, "request", line, host))
            if valid[line] and ready[line]:
                request["taken"] = cycle
                self.asking[core][line] = None
                self.fills.append((cycle, core, "taken", line, request["host"]))
            elif not valid[line] and request is not None:
                self.asking[core][line] = None
                request["dropped"] = cycle
                self.dropping[core][line] = request
                self.drops.append(request)
                self.fills.append((cycle, core, "dropped", line, request["host"]))
            self.after_drop(cycle, core, line, valid[line], ready[line])

    def after_drop(self, cycle, core, line, valid, ready):
        """The two cycles after a line drops its request: the line stays low, an answer there
        is the answer to the dropped request, and the context must show free by the second."""
        request = self.dropping[core][line]
        if request is None:
            return
        since = cycle - request["dropped"]
        if valid and since < 2:
            self.bench.error(f"soft core {core}: line {line} raised again at cycle {cycle}, "
                             f"{since} cycles after it dropped {request}")
        if ready and since < 2 and request["taken"] is None:
            request["taken"] = cycle
            self.fills.append((cycle, core, "taken", line, request["host"]))
        if since >= 2:
            self.dropping[core][line] = None
            context = self.bench.probes.contexts[core][line]
            if not any(context.at(c)[0] == CTX_FREE for c in range(request["dropped"] - 2,
                                                                    cycle + 1)):
                self.bench.error(f"soft core {core}: fill request {request} dropped at cycle "
                                 f"{request['dropped']} before fill_req_ready took it, while "
                                 f"{context} was not freed")

    def launch_of(self, job, after):
        return next((entry for entry in self.launches if entry[1] == job and entry[0] > after),
                    None)

    def first_column(self, job, after):
        return next((c for c, _, j, column, _ in self.columns
                     if j == job and column == 0 and c > after), None)

    def last_column(self, job, after):
        return next((c for c, _, j, _, last in self.columns if j == job and last and c > after),
                    None)

    def fill_requests(self, core, low, high):
        return [request["rise"] for request in self.requests
                if request["core"] == core and low <= request["rise"] <= high]

    def waiting_requests(self, core, cycle):
        """Requests of a core raised by a cycle and neither taken nor dropped before it."""
        return [request for request in self.requests if request["core"] == core and
                request["rise"] <= cycle and
                (request["taken"] is None or request["taken"] >= cycle) and
                request.get("dropped", cycle + 1) > cycle]

    def fill_end(self, core, after):
        return next((c for c, k, kind, _, _ in self.fills if k == core and kind == "end" and
                     c > after), None)


def hold_jobs(bench, jobs):
    """Hold every sensing of the jobs in a set, on top of the page faults."""
    page_faults = bench.faults_of

    def faults(request):
        found = list(page_faults(request))
        if request["job"] in jobs:
            found.append(Fault("hold"))
        return found
    bench.seq_model.fault_for = faults


def median(values, default):
    return int(statistics.median(values)) if values else default


def start_bound(profile, ahead):
    """max(T_it, T_llr, T_ahead + T_fill) of Kyllini-LDPC soft pool, section Start bound, on the
    production profile, with ahead the cycles of the generator's work that the scene lets come
    before the host load: T_it from the cycle-count rules of the soft core, T_llr the host soft
    attempt behind that work, T_ahead that work and the host load's first column, and T_fill a
    host fill behind the rest of a fill of 2 + 256 words."""
    alone = soft_attempt_cycles(profile)
    return max(iteration_cycles(profile), ahead + alone, ahead + FIRST_OFFER + fill_cycles(profile))


def handbacks(bench, job, after):
    """Cycles at which the LLR generator handed a background job back to the table."""
    return [entry[0] for entry in bench.probes.kept.log if entry[1] == job and entry[0] > after]


def held_sensings(bench, job):
    return sum(1 for packet in bench.seq_model.held if packet.request["job"] == job)


def host_start(bench, job, after):
    return next((s for s in bench.probes.host_starts() if s["job"] == job and s["rise"] > after),
                None)


def runs_of(bench, core, job, low, high):
    """Cycles in (low, high) at which a context of the core began running the job."""
    return [entry[0] for entry in bench.probes.transitions
            if entry[1] == core and entry[5] == job and entry[4] == CTX_RUNNING and
            entry[3] != CTX_RUNNING and low < entry[0] < high]


def judge_start(bench, name, job, start, launch, margin):
    """The start bound, once with the 1,000 cycles of the acceptance criterion and once as B of
    the soft pool with the job's own E, from its eligibility to its launch at the generator."""
    figure = start["start"] - start["rise"]
    own = launch - start["rise"]
    bound = own + margin
    if figure > START_BOUND:
        bench.error(f"{name}: host job {job} started {figure} cycles after it became eligible, "
                    f"more than {START_BOUND}")
    if figure > bound:
        bench.error(f"{name}: host job {job} started {figure} cycles after it became eligible, "
                    f"more than B = E + max(T_it, T_llr, T_ahead + T_fill) = {own} + {margin} = "
                    f"{bound}")
    return figure, own, bound


class KeptStart:
    """A background job whose first load was cancelled for a host launch is placed again on soft
    core 0, and an escalated host job is placed beside it while its kept load streams."""

    def __init__(self, bench, trace, production):
        self.bench = bench
        self.trace = trace
        self.production = production
        # the rest of a kept soft attempt that started in the cycle of the host launch
        self.margin = start_bound(production, soft_attempt_cycles(production) - 1)
        self.kept = Traffic(bench, ids=range(0, 40))
        self.hosts = Traffic(bench, ids=range(40, 100))
        self.held = set()
        hold_jobs(bench, self.held)
        self.releases = []
        self.commits = []
        self.rise_to_launch = []
        self.records = []
        self.hits = {name: 0 for name, _, _ in PHASES}

    def host_page(self, die):
        return soft_attempt_page(self.bench, self.production, 1, HOST_BUDGET, (0.01, 0.01, 0.0),
                                 True, die=die)

    def submit_held(self, traffic, page, **fields):
        job = traffic.submit(page, profile=PRODUCTION, start_step=block.STEP_SOFT, **fields)
        self.held.add(job)
        return job

    async def wait_held(self, jobs):
        await self.bench.wait_for(lambda: all(held_sensings(self.bench, j) == 3 for j in jobs),
                                  20_000, f"the three sensings of jobs {jobs} to be held")

    def release(self, job):
        self.held.discard(job)
        self.bench.seq_model.release(lambda packet: packet.request["job"] == job)
        return self.bench.cycle

    async def commit_masks(self, masks):
        """Write the scheduling table's shadow bank, then time only the commit."""
        bench = self.bench
        await bench.load_sched(sched_word0(soft_share=SHARE, credit_window=WINDOW),
                               block.sched_word1(masks), commit=False)

    async def commit(self):
        began = self.bench.cycle
        await self.bench.write(block.REG_COMMIT, block.TABLE_SCHED)
        return began

    @property
    def release_latency(self):
        return median([rise - released for released, rise in self.releases], RELEASE_GUESS)

    @property
    def commit_latency(self):
        return median([launch - began for began, launch in self.commits], COMMIT_GUESS)

    @property
    def launch_latency(self):
        return median(self.rise_to_launch, LAUNCH_GUESS)

    def rise_after(self, job, after):
        return next((cycle for cycle, level in self.bench.probes.edges.get(job, [])
                     if level and cycle > after), None)

    async def run(self, number, aim):
        bench = self.bench
        probes = bench.probes
        trace = self.trace
        core0 = probes.contexts[0]
        await bench.wait_for(lambda: all(c.state == CTX_FREE for c in core0), 40_000,
                             "soft core 0 to be idle")
        await self.commit_masks(MASKS_BACKGROUND)
        await self.commit()
        kept_page = busy_page(bench, self.production, die=1)
        first_host = self.submit_held(self.hosts, self.host_page(2), job_class=0,
                                      iter_budget=HOST_BUDGET)
        host = self.submit_held(self.hosts, self.host_page(3), job_class=0,
                                iter_budget=HOST_BUDGET)
        kept = self.submit_held(self.kept, kept_page, job_class=KEPT_CLASS,
                                iter_budget=KEPT_BUDGET)
        await self.wait_held([first_host, host, kept])
        begun = bench.cycle

        # the first host job waits eligible, no soft core taking host work yet
        released = self.release(first_host)
        await bench.wait_for(lambda: self.rise_after(first_host, released) is not None, 5_000,
                             f"host job {first_host} to become soft-eligible")
        self.releases.append((released, self.rise_after(first_host, released)))
        self.release(kept)
        await bench.wait_for(lambda: core0[0].state == CTX_LOADING and core0[0].job == kept,
                             5_000, f"background job {kept} to load into soft core 0")
        loading = bench.cycle

        # host work onto soft core 0 only, so the host launch cancels the background load and
        # the job waits eligible until the masks allow its class again
        await self.commit_masks(MASKS_HOST)
        await bench.cycles(bench.rng.randint(0, 40))
        began = await self.commit()
        await bench.wait_for(lambda: trace.launch_of(first_host, began) is not None, 2_000,
                             f"the launch of host job {first_host}")
        launched = trace.launch_of(first_host, began)[0]
        self.commits.append((began, launched))
        rise = self.rise_after(first_host, released)
        await bench.wait_for(lambda: handbacks(bench, kept, loading) or
                             trace.last_column(kept, loading) is not None, 2_000,
                             f"the first load of background job {kept} to end")
        if not handbacks(bench, kept, loading):
            bench.error(f"trial {number}: the first load of background job {kept} was not "
                        f"cancelled by the launch of host job {first_host} at cycle {launched}")
            for job in (first_host, kept):
                await bench.wait_job(job, 60_000)
            self.release(host)
            await bench.wait_job(host, 60_000)
            return
        cancelled = handbacks(bench, kept, loading)[0]
        await bench.wait_job(first_host, 40_000)
        await bench.wait_for(lambda: all(c.state == CTX_FREE for c in core0), 10_000,
                             "soft core 0 to be idle after the first host job")

        # the kept load starts from the commit, and the host job is released to launch aim
        # cycles into it
        await self.commit_masks(MASKS_BOTH)
        lead = self.release_latency + self.launch_latency - aim - self.commit_latency
        if lead < 0:
            await self.commit()
            await bench.cycles(-lead)
            released = self.release(host)
        else:
            released = self.release(host)
            await bench.cycles(lead)
            await self.commit()
        await bench.wait_for(lambda: host_start(bench, host, released) is not None, 5_000,
                             f"host job {host} to start on a soft core")
        start = host_start(bench, host, released)
        for job in (host, kept):
            await bench.wait_job(job, 60_000)

        rise = start["rise"]
        self.releases.append((released, rise))
        launch = trace.launch_of(host, released)
        kept_launch = trace.launch_of(kept, cancelled)
        if launch is None or kept_launch is None:
            bench.error(f"trial {number}: launches of host job {host} ({launch}) or of the kept "
                        f"load of background job {kept} ({kept_launch}) not seen")
            return
        self.rise_to_launch.append(launch[0] - rise)
        kept_end = trace.last_column(kept, kept_launch[0])
        offset = launch[0] - kept_launch[0]
        dispatched = probes.host_dispatches.get(host, (None, None))
        phase = next((name for name, low, high in PHASES if low <= offset < high), None)
        if offset < 0 or kept_end is None or launch[0] >= kept_end:
            phase = None
        cancels = handbacks(bench, kept, begun)
        if len(cancels) != 1:
            bench.error(f"trial {number}: background job {kept} was handed back at cycles "
                        f"{cancels}, once expected")
        record = dict(number=number, aim=aim, offset=offset, phase=phase, host=host, kept=kept,
                      rise=rise, launch=launch[0], kept_launch=kept_launch[0], kept_end=kept_end,
                      dispatch=dispatched[0], core=start["core"], start=start["start"],
                      host_first=trace.first_column(host, launch[0]),
                      host_last=trace.last_column(host, launch[0]))
        if phase is None:
            bench.log.info("trial %d: host job %d launched %d cycles after the kept load of job "
                           "%d began (ended at %s), not beside it; not judged: %s", number, host,
                           offset, kept, kept_end, record)
            return
        self.hits[phase] += 1
        figure, own, bound = judge_start(bench, f"trial {number} ({phase})", host, start,
                                         launch[0], self.margin)
        if start["core"] != 0:
            bench.error(f"trial {number}: host job {host} started on soft core {start['core']}, "
                        f"whose mask takes no host work")
        early = runs_of(bench, 0, kept, dispatched[0], start["start"])
        if early:
            bench.error(f"trial {number} ({phase}): background job {kept} began running on soft "
                        f"core 0 at cycle {early[0]}, while host job {host}, placed beside it at "
                        f"cycle {dispatched[0]}, waited to start (it started at "
                        f"{start['start']})")
        record.update(figure=figure, own_e=own, bound=bound, background_ran=early[:1])
        self.records.append(record)
        bench.log.info("trial %d (%s): host job %d eligible at %d, dispatched at %d, launched "
                       "at %d, %d cycles into the kept load of job %d (launch %d, last column "
                       "%s); host load %s to %s; started at %d: %d cycles, E %d, B %d; background "
                       "job began running beside it at %s", number, phase, host, rise,
                       dispatched[0], launch[0], offset, kept, kept_launch[0], kept_end,
                       record["host_first"], record["host_last"], start["start"], figure, own,
                       bound, early[:1] or "no cycle")


async def kept_start(dut, seed):
    wall = time.monotonic()
    bench = SoftBench(dut, seed=seed, max_cycles=160_000, cpl_ready=1.0, sreq_ready=1.0,
                      latency=(0, 0), axis_pause=0.0, axi_pause=0.0, sub_gap=0.0)
    await bench.start()
    production = codes.get_profile("production")
    await bench.setup({PRODUCTION: production}, epoch=0x6B)
    await bench.set_sched(word0=sched_word0(soft_share=SHARE, credit_window=WINDOW),
                          masks=MASKS_BACKGROUND)
    trace = PoolTrace(bench)

    # soft core 1 keeps a background job of class 3 throughout
    other_page = busy_page(bench, production, die=9)
    others = Traffic(bench, ids=range(100, 128))
    running = [True]

    def submit_other(*_):
        if running[0]:
            others.submit(other_page, profile=PRODUCTION, job_class=OTHER_CLASS,
                          start_step=block.STEP_SOFT, iter_budget=OTHER_BUDGET)
    others.on_done.append(submit_other)
    submit_other()
    probes = bench.probes
    await bench.wait_for(lambda: any(c.state == CTX_RUNNING for c in probes.contexts[1]),
                         20_000, "a background job running on soft core 1")

    trials = KeptStart(bench, trace, production)
    number = 0
    while number < len(AIMS) or (min(trials.hits.values()) < LEAST_PER_PHASE and
                                 number < len(AIMS) + MORE_TRIALS):
        await trials.run(number, AIMS[number % len(AIMS)])
        number += 1
    running[0] = False
    missing = [name for name, hits in trials.hits.items() if hits < LEAST_PER_PHASE]
    if missing:
        bench.error(f"phases of the kept load not reached in {number} trials: {missing} "
                    f"({trials.hits})")
    worst = max((r["figure"] for r in trials.records), default=None)
    bench.log.info("kept-load start: %d trials judged, phases %s, worst %s cycles; release to "
                   "eligibility %d, commit to launch %d, eligibility to launch %d; margin "
                   "max(T_it, T_llr, T_ahead + T_fill) %d; kept loads %s", len(trials.records),
                   trials.hits, worst, trials.release_latency, trials.commit_latency,
                   trials.launch_latency, trials.margin, probes.kept.summary())
    await bench.set_sched(masks=soft_masks(0xF, 0xF))
    await bench.finish()
    bench.log.info("%d cycles in %.0f s", bench.cycle, time.monotonic() - wall)


@cocotb.test()
async def test_host_beside_kept_load(dut):
    """Soft core 1 takes background work of class 3 only and holds such a job throughout. A
    background soft attempt of the production profile has its first load on soft core 0
    cancelled by a host launch, and is placed there again once that host job is done. An
    escalated host soft attempt launched early, in the middle or late in the kept load is placed
    beside it and must start within the start bound, with no background iteration before it,
    while the background job is handed back only once and completes as the model decides."""
    await kept_start(dut, seed=721)


class SlowFill:
    """A background load cancelled for a host launch while its context's fill waits on a busy
    fill bus, the kept load that follows into the same context, and a host launch while that
    load waits for its first column."""

    def __init__(self, bench, trace, production, second):
        self.bench = bench
        self.trace = trace
        self.production = production
        self.second = second
        # a put-back and the load of one host job of the other core
        self.margin = start_bound(production, CANCEL + soft_attempt_cycles(production))
        self.jobs = Traffic(bench, ids=range(0, 128))
        self.held = set()
        hold_jobs(bench, self.held)
        self.releases = []
        self.records = []
        self.exposed = 0
        self.dropped = 0

    def submit_held(self, page, profile=PRODUCTION, **fields):
        job = self.jobs.submit(page, profile=profile, **fields)
        self.held.add(job)
        return job

    def release(self, jobs):
        jobs = set(jobs)
        self.held -= jobs
        self.bench.seq_model.release(lambda packet: packet.request["job"] in jobs)
        return self.bench.cycle

    def rise_after(self, job, after):
        return next((cycle for cycle, level in self.bench.probes.edges.get(job, [])
                     if level and cycle > after), None)

    def host_page(self, die):
        return soft_attempt_page(self.bench, self.production, 1, HOST_BUDGET, (0.01, 0.01, 0.0),
                                 True, die=die)

    async def run(self, number, aim):
        bench = self.bench
        probes = bench.probes
        trace = self.trace
        core0 = probes.contexts[0]
        await bench.wait_for(lambda: all(c.state == CTX_FREE for core in probes.contexts
                                         for c in core), 40_000, "both soft cores to be idle")
        await bench.set_sched(word0=sched_word0(soft_share=SHARE, credit_window=WINDOW),
                              masks=FILL_BACKGROUND)
        # both banks hold the same codes, so a commit alone leaves every cache cold
        for index in (PRODUCTION, SECOND):
            await bench.write(block.REG_COMMIT, index)

        codes_by_index = ((PRODUCTION, self.production), (SECOND, self.second))
        hard = []
        for count in range(HARD_JOBS):
            index, code = codes_by_index[count % 2]
            hard.append(self.submit_held(bench.new_page(code), profile=index,
                                         job_class=HARD_CLASS))
        first_host = self.submit_held(self.host_page(2), job_class=0,
                                      start_step=block.STEP_SOFT, iter_budget=HOST_BUDGET)
        host = self.submit_held(self.host_page(3), job_class=0, start_step=block.STEP_SOFT,
                                iter_budget=HOST_BUDGET)
        kept = self.submit_held(busy_page(bench, self.production, die=1), job_class=KEPT_CLASS,
                                start_step=block.STEP_SOFT, iter_budget=KEPT_BUDGET)
        await bench.wait_for(lambda: all(held_sensings(bench, j) == 3
                                         for j in (first_host, host, kept)) and
                             all(held_sensings(bench, j) == 1 for j in hard), 20_000,
                             "every sensing held")
        begun = bench.cycle

        released = self.release([first_host])
        await bench.wait_for(lambda: self.rise_after(first_host, released) is not None, 5_000,
                             f"host job {first_host} to become soft-eligible")
        self.releases.append((released, self.rise_after(first_host, released)))
        # the hard reads go first, so their fills hold the bus when the background load opens
        self.release(hard)
        self.release([kept])
        await bench.wait_for(lambda: core0[0].state == CTX_LOADING and core0[0].job == kept,
                             10_000, f"background job {kept} to load into soft core 0")
        opened = trace.first_column(kept, begun)
        await bench.load_sched(sched_word0(soft_share=SHARE, credit_window=WINDOW),
                               block.sched_word1(FILL_BOTH))
        await bench.wait_for(lambda: handbacks(bench, kept, begun) or
                             trace.last_column(kept, begun) is not None, 2_000,
                             f"the first load of background job {kept} to end")
        if not handbacks(bench, kept, begun):
            bench.error(f"trial {number}: the first load of background job {kept} was not "
                        f"cancelled by the launch of host job {first_host}")
            self.release([host])
            await bench.set_sched(masks=soft_masks(0xF, 0xF))
            for job in [first_host, host, kept] + hard:
                await bench.wait_job(job, 60_000)
            return
        cancelled = handbacks(bench, kept, begun)[0]
        bench.log.info("fill trial %d: background job %d opened at %s and was handed back at %d; "
                       "fills of soft core 0 %s", number, kept, opened, cancelled,
                       [f for f in trace.fills if f[1] == 0 and f[0] >= begun])
        first_launch = trace.launch_of(first_host, begun)
        latency = median([rise - rel for rel, rise in self.releases], RELEASE_GUESS)
        # the host launch comes aim cycles after the end of the host load ahead of the kept one
        wait = first_launch[0] + soft_attempt_cycles(self.production) + aim - latency - bench.cycle
        if wait > 0:
            await bench.cycles(wait)
        released = self.release([host])
        await bench.wait_for(lambda: trace.last_column(first_host, begun) is not None, 2_000,
                             f"the load of host job {first_host} to end")
        first_end = trace.last_column(first_host, begun)
        await bench.wait_for(lambda: host_start(bench, host, released) is not None, 8_000,
                             f"host job {host} to start on a soft core")
        start = host_start(bench, host, released)
        await bench.set_sched(masks=soft_masks(0xF, 0xF))
        for job in [host, kept, first_host] + hard:
            await bench.wait_job(job, 40_000)

        self.releases.append((released, start["rise"]))
        kept_launch = trace.launch_of(kept, cancelled)
        launch = trace.launch_of(host, released)
        if kept_launch is None or launch is None:
            bench.error(f"trial {number}: launches of host job {host} ({launch}) or of the kept "
                        f"load of background job {kept} ({kept_launch}) not seen")
            return
        kept_opened = trace.first_column(kept, kept_launch[0])
        fill_asked = trace.fill_requests(0, opened or begun, cancelled)
        fill_done = trace.fill_end(0, fill_asked[0]) if fill_asked else None
        host_first = trace.first_column(host, launch[0])
        host_last = trace.last_column(host, launch[0])
        # the kept load waits for column 0 from the end of the host load ahead of it
        waiting = kept_opened is not None and first_end < launch[0] < kept_opened
        # a context freed with its request unanswered drops it, so the kept load opens once the
        # host loads ahead of it have ended
        request = next((r for r in trace.requests if r["core"] == 0 and r["line"] == 0 and
                        r["host"] == 0 and (opened or begun) <= r["rise"] <= cancelled), None)
        dropped = request is not None and request.get("dropped") is not None and \
            (request["taken"] is None or request["taken"] >= request["dropped"])
        ahead_end = first_end
        if host_last is not None and kept_opened is not None and host_last < kept_opened:
            ahead_end = max(ahead_end, host_last)
        record = dict(number=number, aim=aim, host=host, kept=kept, first_column=opened,
                      fill_requested=fill_asked[:1], fill_done=fill_done, cancelled=cancelled,
                      first_host_launch=first_launch[0] if first_launch else None,
                      first_host_end=first_end, kept_launch=kept_launch[0],
                      kept_first_column=kept_opened, rise=start["rise"], launch=launch[0],
                      host_first_column=host_first, host_last_column=host_last,
                      start=start["start"], core=start["core"],
                      fills=[f for f in trace.fills if f[1] == 0 and
                             launch[0] <= f[0] <= start["start"]])
        cancels = handbacks(bench, kept, begun)
        if len(cancels) != 1:
            bench.error(f"trial {number}: background job {kept} was handed back at cycles "
                        f"{cancels}, once expected")
        figure, own, bound = judge_start(bench, f"fill trial {number}", host, start, launch[0],
                                         self.margin)
        record.update(figure=figure, own_e=own, bound=bound, met_unopened=waiting,
                      dropped=request.get("dropped") if dropped else None)
        self.records.append(record)
        bench.log.info("fill trial %d: %s", number, record)
        if dropped and not waiting:
            self.dropped += 1
            if kept_opened is None or kept_opened > ahead_end + FIRST_COLUMN:
                bench.error(f"fill trial {number}: the fill request of background job {kept} "
                            f"was dropped at cycle {request['dropped']} and the loads ahead of "
                            f"its kept load ended at {ahead_end}, but the kept load took column "
                            f"0 at {kept_opened}, more than {FIRST_COLUMN} cycles later")
        if not waiting:
            bench.log.info("fill trial %d: the launch of host job %d did not meet the kept load "
                           "waiting for its first column", number, host)
            return
        self.exposed += 1
        if host_first is None or host_first > launch[0] + FIRST_COLUMN:
            bench.error(f"fill trial {number}: host job {host} launched at cycle {launch[0]} "
                        f"while the kept load of background job {kept} waited for column 0 (it "
                        f"opened at {kept_opened}); the host load's first column came at "
                        f"{host_first}, more than {FIRST_COLUMN} cycles later")
        if host_first is not None and host_first > kept_opened:
            bench.error(f"fill trial {number}: the load of host job {host} waited behind the "
                        f"kept load of background job {kept}, which took column 0 at "
                        f"{kept_opened}, after the host launch at {launch[0]}")


async def slow_fill(dut, seed):
    wall = time.monotonic()
    bench = SoftBench(dut, seed=seed, max_cycles=120_000, cpl_ready=1.0, sreq_ready=1.0,
                      latency=(0, 0), axis_pause=0.0, axi_pause=0.0, sub_gap=0.0)
    await bench.start()
    production = codes.get_profile("production")
    second = sweep_variant(production, 2)
    await bench.setup({PRODUCTION: production, SECOND: second}, epoch=0x6C)
    for index, code in ((PRODUCTION, production), (SECOND, second)):
        await bench.load_profile(index, code, commit=False)
    trace = PoolTrace(bench)
    trials = SlowFill(bench, trace, production, second)
    for number, aim in enumerate(FILL_AIMS):
        await trials.run(number, aim)
    if not trials.exposed and not trials.dropped:
        bench.error(f"in {len(FILL_AIMS)} trials no host launch met a kept load waiting for "
                    f"column 0, and no cancel dropped the waiting fill request of its context")
    bench.log.info("slow fill: %d of %d trials met the kept load waiting for column 0 and %d "
                   "saw the request dropped, worst start %s cycles, margin %d; kept loads %s",
                   trials.exposed, len(FILL_AIMS), trials.dropped,
                   max((r["figure"] for r in trials.records), default=None), trials.margin,
                   bench.probes.kept.summary())
    await bench.set_sched(masks=soft_masks(0xF, 0xF))
    await bench.finish()
    bench.log.info("%d cycles in %.0f s", bench.cycle, time.monotonic() - wall)


@cocotb.test()
async def test_host_beside_kept_load_waiting_for_fill(dut):
    """Just after a commit of both profiles, twelve hard jobs alternating between them keep the
    fill bus busy while a background soft attempt opens its load on soft core 0, so its fill
    waits. A host launch for soft core 1 cancels that load, and the job is placed again in the
    same context. The freed context drops its fill request, so the kept load opens once the host
    loads ahead of it have ended. Where a kept load still waits for column 0 behind a fill, an
    escalated host soft attempt launched then must not wait behind it: its first column comes
    within 16 cycles of its launch. The host job starts within the start bound, and the
    background job is handed back only once and completes as the model decides."""
    await slow_fill(dut, seed=722)
