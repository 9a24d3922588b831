import collections

from bench import BenchError
from soft_env import split_array

NUM_HARD = 6
CLOCK_MHZ = 400
BEAT_BYTES = 64

# election latencies to the dispatch seen at the job table, and the cycles after a dispatch in
# which the pool may make none (Job table and hard-pool scheduler, section Scheduler)
HOST_ELECTION_CYCLES = 5
ELECTION_CYCLES = 7
HOST_STALE_CYCLES = 4
STALE_CYCLES = 6
# reset and the first elections after it are left out
SETTLE_CYCLES = 8

CTX_FREE = 0


def probe(bench, name):
    try:
        return getattr(bench.dut, name)
    except AttributeError as exc:
        raise BenchError(f"probe {name} is not in kyl_top: {exc!r}") from exc


class Probes:
    """Values of the watched nets, each read at most once a cycle and only when a rule asks."""

    def __init__(self, bench):
        self.bench = bench
        self.handles = {}
        self.cycle = None
        self.values = {}
        self.units = [bench.dut.g_soft[core].u_core for core in range(bench.soft_cores)]

    def fresh(self):
        if self.cycle != self.bench.cycle:
            self.cycle = self.bench.cycle
            self.values = {}

    def __call__(self, name):
        self.fresh()
        if name not in self.values:
            handle = self.handles.get(name)
            if handle is None:
                handle = self.handles[name] = probe(self.bench, name)
            value = handle.value
            if not value.is_resolvable:
                self.bench.error(f"{name} is {value}")
                self.values[name] = 0
            else:
                self.values[name] = int(value) if len(value) == 1 else value.to_unsigned()
        return self.values[name]

    def contexts(self):
        """(state, job) of every soft context, by (core, ctx)."""
        self.fresh()
        if "contexts" not in self.values:
            states = {}
            for core, unit in enumerate(self.units):
                state = split_array(unit.ctx_state, 2, 3)
                job = split_array(unit.ctx_job, 2, 7)
                for ctx in range(2):
                    states[(core, ctx)] = (state[ctx], job[ctx])
            self.values["contexts"] = states
        return self.values["contexts"]


def bits(value):
    index = 0
    while value:
        if value & 1:
            yield index
        value >>= 1
        index += 1


def track_rises(since, previous, eligible, cycle):
    """Keep the cycle at which each set bit of an eligibility vector rose, and drop it when the bit
    falls; returns the vector to compare against in the next cycle."""
    changed = eligible ^ previous
    for job in bits(changed & eligible):
        since[job] = cycle
    for job in bits(changed & previous):
        since.pop(job, None)
    return eligible


class StreamWatch:
    """s_axis_tready against the ingest rule: low in reset and otherwise only while the write
    stage holds a beat that sense-buffer port 0 refuses, which the shipped build never does."""

    def __init__(self, bench):
        self.bench = bench
        self.offered = 0
        self.accepted = 0
        self.low_cycles = []
        self.window = None
        bench.on_cycle.append(self.sample)

    def sample(self, cycle):
        bench = self.bench
        valid = bench.high("s_axis_tvalid")
        ready = bench.high("s_axis_tready")
        if not ready:
            self.low_cycles.append(cycle - bench.reset_cycle)
            if len(self.low_cycles) <= 5:
                bench.error(f"s_axis_tready low {cycle - bench.reset_cycle} cycles after reset"
                            f"{' with a beat offered' if valid else ''}")
        if valid:
            self.offered += 1
            self.accepted += int(ready)
        if self.window is not None:
            self.window.append((valid, ready))

    def open(self):
        self.window = []

    def close(self):
        """Offered and accepted cycles of the window, from its first offered beat to its last, and
        the longest run of cycles with tvalid high."""
        window, self.window = self.window or [], None
        while window and not window[-1][0]:
            window.pop()
        first = next((k for k, (valid, _) in enumerate(window) if valid), len(window))
        window = window[first:]
        run = longest = 0
        for valid, _ in window:
            run = run + 1 if valid else 0
            longest = max(longest, run)
        offered = sum(valid for valid, _ in window)
        accepted = sum(valid and ready for valid, ready in window)
        return len(window), offered, accepted, longest

    def report(self):
        self.bench.log.info("ingest: %d beats offered out of reset, %d accepted, s_axis_tready low "
                            "in %d cycles", self.offered, self.accepted, len(self.low_cycles))


class ElectionWatch:
    """Hard dispatches against the election timing of the job table and hard-pool scheduler.

    A core is free for an election while core_free and its CORE_ENABLE bit are high, no dispatch
    of its own is pending, and dispatch_pending was seen high and low again since its last dispatch. Whenever a core has
    been free and a job hard-eligible for ELECTION_CYCLES, and no hard dispatch was made in the
    last STALE_CYCLES cycles, the cycle must carry a dispatch. While a host job is hard-eligible
    only host jobs count, with HOST_ELECTION_CYCLES and HOST_STALE_CYCLES, and no background job
    may be dispatched. The dispatch leaves a register of the scheduler, so it names a job that was
    eligible in the cycle before and is judged against the host jobs of that cycle that were not
    dispatched yet, whose bits fall only after the dispatch. Every class
    mask must allow every core, which holds while the scheduling table keeps its reset value."""

    def __init__(self, bench, probes):
        self.bench = bench
        self.probes = probes
        self.previous = 0
        self.since = {}
        self.blocked = [False] * NUM_HARD
        self.pending_seen = [False] * NUM_HARD
        self.open_since = [None] * NUM_HARD
        self.last_dispatch = None
        self.last_host_dispatch = None
        self.taken = set()
        self.dispatches = 0
        self.latencies = collections.Counter()
        self.late = 0
        self.worst_late = (0, None)
        self.stretch = 0
        bench.on_cycle.append(self.sample)

    def sample(self, cycle):
        bench = self.bench
        probes = self.probes
        eligible = probes("hard_eligible")
        before = self.previous
        self.previous = track_rises(self.since, self.previous, eligible, cycle)
        # a job stays taken while its bit may still be judged, up to a cycle after it falls
        self.taken = {job for job in self.taken if before >> job & 1 or job in self.since}
        dispatch = probes("hard_dispatch_valid")

        # the core status matters only to a rule that can apply, or to a core still blocked
        if not (eligible or dispatch or any(self.blocked)):
            self.open_since = [None] * NUM_HARD
            self.stretch = 0
            return
        free = probes("core_free")
        pending = probes("dispatch_pending")
        enabled = probes("core_enabled")
        # dispatch_pending shows a dispatch from the cycle it reaches the job table, so its
        # latency counts from the cycles before
        opened = list(self.open_since)
        ready = []
        for core in range(NUM_HARD):
            if pending >> core & 1:
                self.pending_seen[core] = True
            elif self.pending_seen[core]:
                self.blocked[core] = False
            open_now = free >> core & 1 and enabled >> core & 1 and not pending >> core & 1 and \
                not self.blocked[core]
            if open_now and self.open_since[core] is None:
                self.open_since[core] = cycle
            elif not open_now:
                self.open_since[core] = None
            if open_now:
                ready.append(core)

        settled = cycle - bench.reset_cycle >= SETTLE_CYCLES
        if dispatch:
            self.dispatched(cycle, probes("hard_dispatch_job"), probes("hard_dispatch_core"),
                            free & enabled, settled, before, opened)
            return
        # while any host job is hard-eligible every core waits for the host winner
        hosts = [job for job in self.since if self.host(job) and job not in self.taken]
        bound = HOST_ELECTION_CYCLES if hosts else ELECTION_CYCLES
        if hosts:
            waiting = [job for job in hosts if self.since[job] <= cycle - bound]
            quiet = self.last_host_dispatch is None or \
                self.last_host_dispatch <= cycle - HOST_STALE_CYCLES - 1
        else:
            waiting = [job for job, start in self.since.items() if start <= cycle - bound]
            quiet = self.last_dispatch is None or self.last_dispatch <= cycle - STALE_CYCLES - 1
        ready = [core for core in ready if self.open_since[core] <= cycle - bound]
        if settled and ready and waiting and quiet:
            self.late += 1
            self.stretch += 1
            if self.stretch > self.worst_late[0]:
                self.worst_late = (self.stretch, cycle)
            if self.late <= 5:
                bench.error(f"no hard dispatch while core {ready[0]} has been free since cycle "
                            f"{self.open_since[ready[0]]} and job {min(waiting)} hard-eligible "
                            f"since cycle {self.since[min(waiting)]}, last dispatch at cycle "
                            f"{self.last_dispatch}")
        else:
            self.stretch = 0

    def dispatched(self, cycle, job, core, open_cores, settled, before, opened):
        bench = self.bench
        self.stretch = 0
        if not before >> job & 1:
            bench.error(f"hard dispatch of job {job}, which was not hard-eligible in the cycle "
                        f"before")
        # dispatch_pending of the core may already show this dispatch
        if core >= NUM_HARD or self.blocked[core] or not open_cores >> core & 1:
            bench.error(f"hard dispatch of job {job} to core {core}, which is not free")
        elif settled and job in self.since:
            start = max(self.since[job], opened[core] or cycle)
            self.latencies[cycle - start] += 1
        host = self.host(job)
        waiting = [other for other in bits(before) if self.host(other) and other not in self.taken]
        if not host and waiting:
            bench.error(f"hard dispatch of background job {job} while host job {waiting[0]} was "
                        f"hard-eligible and not dispatched in the cycle before")
        self.taken.add(job)
        self.dispatches += 1
        self.last_dispatch = cycle
        if host:
            self.last_host_dispatch = cycle
        if core < NUM_HARD:
            self.blocked[core] = True
            self.pending_seen[core] = False

    def host(self, job_id):
        job = self.bench.model.jobs.get(job_id)
        return job is not None and job.host

    def report(self):
        worst = max(self.latencies, default=None)
        self.bench.log.info(
            "hard elections: %d dispatches, worst %s cycles from the later of eligibility and a "
            "free core to the dispatch (%s), %d cycles without a dispatch past the bound, longest "
            "run %d ending at cycle %s", self.dispatches, worst,
            ", ".join(f"{k}: {v}" for k, v in sorted(self.latencies.items())), self.late,
            *self.worst_late)


class SoftElectionWatch:
    """Soft dispatches against the election timing of an idle soft core: enabled, not draining,
    no dispatch pending, and both contexts free with no dispatch to them still unseen. While a
    core has been idle for ELECTION_CYCLES and no soft dispatch was made in the last STALE_CYCLES
    cycles, a job that has been soft-eligible for ELECTION_CYCLES gets a dispatch, a host job
    first whenever one is soft-eligible, because an idle core is the first place of a host winner
    and takes a background winner when no host job waits. A dispatch names a job that was
    soft-eligible in the cycle before."""

    def __init__(self, bench, probes):
        self.bench = bench
        self.probes = probes
        self.previous = 0
        self.since = {}
        self.taken = {}
        self.idle_since = [None] * bench.soft_cores
        self.last_dispatch = None
        self.dispatches = 0
        self.latencies = collections.Counter()
        self.late = 0
        bench.on_cycle.append(self.sample)

    def sample(self, cycle):
        bench = self.bench
        probes = self.probes
        eligible = probes("soft_eligible")
        before = self.previous
        self.previous = track_rises(self.since, self.previous, eligible, cycle)
        # A background load that a host load cancels returns its job, which is soft-eligible again
        # and never shows in the context it was sent to (Kyllini-LDPC LLR generator, section
        # Cancels and returns), so the context is free again from that rise.
        rises = eligible & ~before
        for place, job in list(self.taken.items()):
            if rises >> job & 1:
                del self.taken[place]
        dispatch = probes("soft_dispatch_valid")
        if not (eligible or dispatch or self.taken):
            self.idle_since = [None] * bench.soft_cores
            return
        pending = probes("dispatch_pending") >> NUM_HARD
        enabled = probes("core_enabled") >> NUM_HARD
        draining = probes("core_draining") >> NUM_HARD
        contexts = probes.contexts()

        idled = list(self.idle_since)
        idle = []
        for core in range(bench.soft_cores):
            for ctx in range(2):
                state, job = contexts[(core, ctx)]
                # the context's own state covers it once it shows the dispatched job
                if state != CTX_FREE and self.taken.get((core, ctx)) == job:
                    del self.taken[(core, ctx)]
            free = all(contexts[(core, ctx)][0] == CTX_FREE and (core, ctx) not in self.taken
                       for ctx in range(2))
            if free and enabled >> core & 1 and not draining >> core & 1 and \
                    not pending >> core & 1:
                if self.idle_since[core] is None:
                    self.idle_since[core] = cycle
                idle.append(core)
            else:
                self.idle_since[core] = None

        settled = cycle - bench.reset_cycle >= SETTLE_CYCLES
        if dispatch:
            self.dispatched(cycle, contexts, enabled, draining, settled, before, idled)
            return
        hosts = [job for job in self.since if self.host(job)]
        candidates = hosts or list(self.since)
        waiting = [job for job in candidates if self.since[job] <= cycle - ELECTION_CYCLES]
        quiet = self.last_dispatch is None or self.last_dispatch <= cycle - STALE_CYCLES - 1
        idle = [core for core in idle if self.idle_since[core] <= cycle - ELECTION_CYCLES]
        if settled and idle and waiting and quiet:
            self.late += 1
            if self.late <= 5:
                bench.error(f"no soft dispatch while soft core {idle[0]} has been idle since "
                            f"cycle {self.idle_since[idle[0]]} and job {min(waiting)} soft-eligible "
                            f"since cycle {self.since[min(waiting)]}, last soft dispatch at cycle "
                            f"{self.last_dispatch}")

    def dispatched(self, cycle, contexts, enabled, draining, settled, before, idled):
        bench = self.bench
        job = self.probes("soft_dispatch_job")
        core = self.probes("soft_dispatch_core")
        ctx = self.probes("soft_dispatch_ctx")
        if not before >> job & 1:
            bench.error(f"soft dispatch of job {job}, which was not soft-eligible in the cycle "
                        f"before")
        if contexts.get((core, ctx), (None,))[0] != CTX_FREE or (core, ctx) in self.taken or \
                not enabled >> core & 1 or draining >> core & 1:
            bench.error(f"soft dispatch of job {job} to soft core {core} context {ctx}, which is "
                        f"not free")
        elif settled and job in self.since and idled[core] is not None:
            self.latencies[cycle - max(self.since[job], idled[core])] += 1
        self.taken[(core, ctx)] = job
        self.dispatches += 1
        self.last_dispatch = cycle

    def host(self, job_id):
        job = self.bench.model.jobs.get(job_id)
        return job is not None and job.host

    def report(self):
        self.bench.log.info(
            "soft elections: %d dispatches, worst %s cycles from the later of eligibility and an "
            "idle soft core to the dispatch (%s), %d cycles without a dispatch past the bound",
            self.dispatches, max(self.latencies, default=None),
            ", ".join(f"{k}: {v}" for k, v in sorted(self.latencies.items())), self.late)


class ReadHoldWatch:
    """No decoder holds a job whose read is out: from the cycle its sense request is taken on the
    port to the end of its last packet, the job is dispatched to no core and is eligible for
    neither pool, and no soft context holds it when the request is taken. A context can take the
    job later only through a soft dispatch."""

    def __init__(self, bench, probes):
        self.bench = bench
        self.probes = probes
        self.waiting_cycles = 0
        self.reads = 0
        self.held = 0
        bench.on_cycle.append(self.sample)
        bench.on_request.append(self.request)

    def waiting(self):
        jobs = set()
        for job in self.bench.model.jobs.values():
            if job.steps and job.steps[-1].read_in_cycle is None and job.steps[-1].requests:
                jobs.add(job.id)
        return jobs

    def found(self, what):
        self.held += 1
        if self.held <= 5:
            self.bench.error(f"{what} while its read is out")

    def request(self, request, job):
        self.reads += 1
        for (core, ctx), (state, holder) in self.probes.contexts().items():
            if state != CTX_FREE and holder == job.id:
                self.found(f"soft core {core} context {ctx} holding job {job.id} in state {state}")

    def sample(self, cycle):
        probes = self.probes
        waiting = self.waiting()
        if not waiting:
            return
        self.waiting_cycles += len(waiting)
        if probes("hard_dispatch_valid") and probes("hard_dispatch_job") in waiting:
            self.found(f"a hard dispatch of job {probes('hard_dispatch_job')}")
        if self.bench.soft_cores and probes("soft_dispatch_valid") and \
                probes("soft_dispatch_job") in waiting:
            self.found(f"a soft dispatch of job {probes('soft_dispatch_job')}")
        names = ["hard_eligible"] + (["soft_eligible"] if self.bench.soft_cores else [])
        for name in names:
            vector = probes(name)
            if vector:
                for job in waiting:
                    if vector >> job & 1:
                        self.found(f"job {job} in {name}")

    def report(self):
        self.bench.log.info("reads out: %d sense requests, %d job-cycles waiting, %d cycles with "
                            "the job held or eligible", self.reads, self.waiting_cycles, self.held)


def watch_all(bench):
    """The port checks on a test that leaves the scheduling table at its reset value."""
    probes = Probes(bench)
    watches = [StreamWatch(bench), ElectionWatch(bench, probes), ReadHoldWatch(bench, probes)]
    if bench.soft_cores:
        watches.append(SoftElectionWatch(bench, probes))
    return watches


def watch_elections(bench):
    """The election checks alone, for a long test where the other watches cost too much time."""
    probes = Probes(bench)
    watches = [ElectionWatch(bench, probes)]
    if bench.soft_cores:
        watches.append(SoftElectionWatch(bench, probes))
    return watches


def report_all(watches):
    for watch in watches:
        watch.report()
