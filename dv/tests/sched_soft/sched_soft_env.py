import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly

CLOCK_PERIOD_NS = 2.5
NUM_JOBS = 128
NUM_HARD = 6
NUM_SOFT = 2
NUM_CTX = 2
CLASS_HOST = 0

FREE, LOADING, LOADED, RUNNING, SUSPENDED, UNLOADING = range(6)
STATE_NAMES = ["free", "loading", "loaded", "running", "suspended", "unloading"]

# job table: dispatch to the launch reaching the generator, and a hand-back to eligibility
LAUNCH_DELAY = 3
RETURN_DELAY = 3
# the dispatch leaves a register a cycle after the pick, and the job table drops the job's
# eligibility in the cycle after it sees the dispatch
DISPATCH_DELAY = 1

# the credit takes an iteration two cycles after its pulse
CREDIT_LATENCY = 2

# core credits are held within one iteration's worth
CORE_LIMIT = 256
HALF_SHARE = 128
# class mask bits of the background classes
BACKGROUND_CLASSES = 0xE
# election key at which a background winner is placed as if the credit were positive
AGE_LIMIT = 1 << 18

# a context that must leave sees its yield or cancel within these cycles
YIELD_LIMIT = 2
CANCEL_LIMIT = NUM_SOFT * NUM_CTX + 1


class Job:
    def __init__(self, job, cls, deadline, iterations, budget=30):
        self.job = job
        self.cls = cls
        self.deadline = deadline
        self.iterations = iterations
        self.budget = budget
        self.state = "new"
        self.since = 0
        self.ready_at = None
        self.abort = False
        self.outcome = None
        self.placements = []
        self.started_at = None
        self.eligible_at = None

    @property
    def host(self):
        return self.cls == CLASS_HOST


class Context:
    def __init__(self):
        self.state = FREE
        self.job = None
        self.host = False
        self.done_iterations = 0
        self.yield_pending = False
        self.unload_left = 0
        self.unload_kind = None


class CoreModel:
    """Two contexts of a soft core, as the soft-pool specification describes them."""

    def __init__(self, bench, index):
        self.bench = bench
        self.index = index
        self.ctx = [Context() for _ in range(NUM_CTX)]
        self.running = None
        self.pass_left = 0
        self.switch_pending = False
        self.switch_target = 0
        self.iteration_done = False
        self.iteration_host = False
        self.iteration_length = 40
        self.unload_length = 6

    def holds(self, k):
        return self.ctx[k].state in (LOADING, LOADED, SUSPENDED)

    def startable(self, k):
        c = self.ctx[k]
        return c.state in (LOADED, SUSPENDED) and not c.yield_pending

    def switch_live(self):
        return (self.switch_pending and self.holds(self.switch_target) and
                not self.ctx[self.switch_target].yield_pending)

    def control(self, switch, switch_ctx, yields, yield_ctx):
        if switch:
            self.switch_pending = self.holds(switch_ctx)
            self.switch_target = switch_ctx
        if yields:
            c = self.ctx[yield_ctx]
            if c.state in (LOADED, SUSPENDED):
                self.unload(yield_ctx, "return")
            elif c.state in (LOADING, RUNNING):
                c.yield_pending = True

    def unload(self, k, kind):
        c = self.ctx[k]
        c.state = UNLOADING
        c.unload_left = self.unload_length
        c.unload_kind = kind
        c.yield_pending = False

    def cancel(self, k):
        c = self.ctx[k]
        assert c.state in (LOADING, LOADED), f"cancel of a {STATE_NAMES[c.state]} context"
        c.state = FREE
        c.yield_pending = False

    def load_first(self, k, job):
        c = self.ctx[k]
        assert c.state == FREE, f"core {self.index} context {k} loads while {STATE_NAMES[c.state]}"
        c.state = LOADING
        c.job = job
        c.host = job.host
        c.done_iterations = 0
        c.yield_pending = False

    def load_last(self, k):
        self.ctx[k].state = LOADED

    def step(self, cycle):
        self.iteration_done = False
        self.iteration_host = False

        # pass end is a preemption point
        if self.running is not None:
            self.pass_left -= 1
            if self.pass_left == 0:
                k = self.running
                c = self.ctx[k]
                c.done_iterations += 1
                self.iteration_done = True
                self.iteration_host = c.host
                if c.done_iterations >= min(c.job.iterations, c.job.budget):
                    self.unload(k, "done")
                    self.running = None
                elif c.yield_pending:
                    self.unload(k, "return")
                    self.running = None
                elif self.switch_live() and self.switch_target != k:
                    c.state = SUSPENDED
                    self.running = None
                else:
                    self.pass_left = self.iteration_length

        # an idle core takes the switch target, else a host context first
        if self.running is None:
            pick = None
            if self.switch_live():
                if self.startable(self.switch_target):
                    pick = self.switch_target
            else:
                for k in range(NUM_CTX):
                    if self.startable(k) and (pick is None or (self.ctx[k].host and
                                                               not self.ctx[pick].host)):
                        pick = k
            if pick is not None:
                c = self.ctx[pick]
                c.state = RUNNING
                self.running = pick
                self.pass_left = self.iteration_length
                if self.switch_pending and self.switch_target == pick:
                    self.switch_pending = False
                if c.job.started_at is None:
                    c.job.started_at = cycle
        if self.switch_pending and not self.switch_live():
            self.switch_pending = False

        # output or hand-back
        for k, c in enumerate(self.ctx):
            if c.state == UNLOADING:
                c.unload_left -= 1
                if c.unload_left == 0:
                    c.state = FREE
                    if c.unload_kind == "done":
                        self.bench.table.finish(c.job, cycle)
                    else:
                        self.bench.table.hand_back(c.job, cycle)


class GeneratorModel:
    """LLR generator: launches in order of arrival, host loads first, one load at a time."""

    def __init__(self, bench):
        self.bench = bench
        self.arriving = []
        self.queued = []
        self.active = None
        self.pending = [[False] * NUM_CTX for _ in range(NUM_SOFT)]
        self.pending_next = [[False] * NUM_CTX for _ in range(NUM_SOFT)]
        self.load_length = 12
        self.stalled = False

    def launch(self, job, core, ctx, cycle):
        self.arriving.append((cycle + LAUNCH_DELAY, job, core, ctx))

    def cancel_request(self, core, ctx, cycle):
        for entry in self.queued:
            if entry[1] == core and entry[2] == ctx:
                self.queued.remove(entry)
                self.pending_next[core][ctx] = False
                self.bench.table.hand_back(entry[0], cycle)
                return
        if self.active is not None and self.active[1] == core and self.active[2] == ctx:
            job = self.active[0]
            self.bench.cores[core].cancel(ctx)
            self.active = None
            self.pending_next[core][ctx] = False
            self.bench.table.hand_back(job, cycle)

    def step(self, cycle):
        for entry in list(self.arriving):
            if entry[0] <= cycle:
                self.arriving.remove(entry)
                _, job, core, ctx = entry
                self.queued.append((job, core, ctx))
                self.pending_next[core][ctx] = True

        if self.active is not None:
            job, core, ctx, left = self.active
            left -= 1
            if left == 0:
                self.bench.cores[core].load_last(ctx)
                self.active = None
                self.pending_next[core][ctx] = False
            else:
                self.active = (job, core, ctx, left)

        if self.active is None and not self.stalled:
            ready = [e for e in self.queued if self.pending[e[1]][e[2]]]
            ready.sort(key=lambda e: not e[0].host)
            if ready:
                job, core, ctx = ready[0]
                self.queued.remove(ready[0])
                self.bench.cores[core].load_first(ctx, job)
                self.active = (job, core, ctx, self.load_length)

    def advance(self):
        self.pending = [row[:] for row in self.pending_next]


class TableModel:
    """Soft-eligibility and abort marks of the job table."""

    def __init__(self, bench):
        self.bench = bench
        self.jobs = {}
        self.returning = []

    def add(self, job, cycle, delay=0):
        assert job.job not in self.jobs or self.jobs[job.job].state in ("done", "aborted")
        self.jobs[job.job] = job
        job.state = "returning"
        self.returning.append((cycle + delay, job))

    def eligible(self, job_id):
        job = self.jobs.get(job_id)
        return job is not None and job.state == "eligible"

    def dispatch(self, job, core, ctx, cycle):
        assert job.state == "eligible", f"job {job.job} dispatched while {job.state}"
        job.state = "placed"
        job.placements.append((cycle, core, ctx))
        self.bench.generator.launch(job, core, ctx, cycle + DISPATCH_DELAY)

    def hand_back(self, job, cycle):
        assert job.state == "placed", f"job {job.job} handed back while {job.state}"
        if job.abort:
            job.state = "aborted"
            job.outcome = ("aborted", cycle)
        else:
            job.state = "returning"
            self.returning.append((cycle + RETURN_DELAY, job))

    def finish(self, job, cycle):
        assert job.state == "placed", f"job {job.job} finished while {job.state}"
        job.state = "done"
        job.outcome = ("aborted" if job.abort else "done", cycle)

    def abort(self, job_id, cycle):
        job = self.jobs[job_id]
        job.abort = True
        if job.state in ("eligible", "returning"):
            job.state = "aborted"
            job.outcome = ("aborted", cycle)

    def step(self, cycle):
        for entry in list(self.returning):
            if entry[0] <= cycle and entry[1].state == "returning":
                self.returning.remove(entry)
                job = entry[1]
                job.state = "eligible"
                job.since = cycle
                if job.eligible_at is None:
                    job.eligible_at = cycle

    def live(self):
        return [j for j in self.jobs.values() if j.state not in ("done", "aborted")]


class Bench:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.table = TableModel(self)
        self.generator = GeneratorModel(self)
        self.cores = [CoreModel(self, i) for i in range(NUM_SOFT)]
        self.class_weight = [0, 0, 0, 0]
        self.aging_shift = 4
        self.masks = [0xF] * (NUM_HARD + NUM_SOFT)
        self.soft_share = 64
        self.credit_window = 16
        self.enabled = [True] * NUM_SOFT
        self.draining = [False] * NUM_SOFT
        self.written = {}
        self.errors = []
        self.dispatches = []
        self.switches = []
        # model of the scheduler's own state, from the specification
        self.credit = 0
        self.credit_steps = []
        self.core_credit = [0] * NUM_SOFT
        self.core_steps = []
        self.shares = [64, 64]
        self.protectable = [(True,) * NUM_SOFT] * 2
        self.protected = set()
        self.protected_seen = set()
        self.placed = {}
        self.previous = None
        self.leave_since = {}
        self.background_waited = False
        # cycles that soft_eligible stays high after a dispatch, as a late job table would
        self.eligible_lag = DISPATCH_DELAY
        self.last_pick = None

    # ports

    def write(self, name, value):
        if self.written.get(name) != value:
            getattr(self.dut, name).value = value
            self.written[name] = value

    async def start(self):
        # written at once, ahead of the first evaluation of the start state
        self.dut.rst_n.set(Immediate(0))
        self.dut.clk.set(Immediate(0))
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_PERIOD_NS, unit="ns").start())
        self.drive()
        for _ in range(3):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    def occupancy(self):
        """Per core and context: (taken, host, job, state) as the specification defines taken."""
        view = []
        for i, core in enumerate(self.cores):
            row = []
            for k, c in enumerate(core.ctx):
                placed = (i, k) in self.placed
                taken = placed or self.generator.pending[i][k] or c.state != FREE
                if c.state != FREE:
                    job, host = c.job, c.host
                elif placed:
                    job = self.placed[(i, k)][0]
                    host = job.host
                else:
                    job = self.queued_job(i, k)
                    host = job.host if job else False
                row.append((taken, host, job, c.state))
            view.append(row)
        return view

    def queued_job(self, core, ctx):
        for entry in self.generator.queued:
            if entry[1] == core and entry[2] == ctx:
                return entry[0]
        if self.generator.active and self.generator.active[1:3] == (core, ctx):
            return self.generator.active[0]
        return None

    def drive(self):
        eligible = 0
        marks = 0
        classes = 0
        deadlines = 0
        since = 0
        for job_id, job in self.table.jobs.items():
            late = (job.state == "placed" and job.placements and
                    self.cycle - job.placements[-1][0] <= self.eligible_lag)
            if job.state == "eligible" or late:
                eligible |= 1 << job_id
            if job.abort and job.state not in ("done", "aborted"):
                marks |= 1 << job_id
            classes |= job.cls << (2 * job_id)
            deadlines |= (job.deadline & 0xFFFFFFFF) << (32 * job_id)
            since |= (job.since & 0xFFFFFFFF) << (32 * job_id)
        self.write("soft_eligible", eligible)
        self.write("job_abort_mark", marks)
        self.write("job_class", classes)
        self.write("job_deadline", deadlines)
        self.write("job_since", since)
        self.write("now", self.cycle & 0xFFFFFFFF)
        self.write("hard_eligible", 0)
        self.write("core_free", 0)
        self.write("core_load_start", 0)
        weights = 0
        for c, w in enumerate(self.class_weight):
            weights |= w << (8 * c)
        self.write("class_weight", weights)
        self.write("aging_shift", self.aging_shift)
        masks = 0
        for c, m in enumerate(self.masks):
            masks |= m << (4 * c)
        self.write("class_mask", masks)
        self.write("soft_share", self.soft_share)
        self.write("credit_window", self.credit_window)
        enabled = (1 << NUM_HARD) - 1
        draining = 0
        for i in range(NUM_SOFT):
            enabled |= int(self.enabled[i]) << (NUM_HARD + i)
            draining |= int(self.draining[i]) << (NUM_HARD + i)
        self.write("core_enabled", enabled)
        self.write("core_draining", draining)
        states = jobs = hosts = pending = done = host_done = 0
        for i, core in enumerate(self.cores):
            for k, c in enumerate(core.ctx):
                n = i * NUM_CTX + k
                states |= c.state << (3 * n)
                jobs |= (c.job.job if c.job else 0) << (7 * n)
                hosts |= int(c.host) << n
                pending |= int(self.generator.pending[i][k]) << n
            done |= int(core.iteration_done) << i
            host_done |= int(core.iteration_host) << i
        self.write("ctx_state", states)
        self.write("ctx_job", jobs)
        self.write("ctx_host", hosts)
        self.write("llr_pending", pending)
        self.write("iteration_done", done)
        self.write("iteration_host", host_done)

    def error(self, text):
        message = f"cycle {self.cycle}: {text}"
        self.dut._log.error(message)
        self.errors.append(message)

    # scheduler rules of the specification

    def host_waiting(self, core):
        if not self.masks[NUM_HARD + core] & 1:
            return False
        return any(j.state == "eligible" and j.host for j in self.table.jobs.values())

    def background_waiting(self):
        return any(j.state == "eligible" and not j.host for j in self.table.jobs.values())

    @staticmethod
    def protected_limit(share, cores):
        """P: the count the share asks for, within the protectable cores."""
        return min(cores, NUM_SOFT if share > HALF_SHARE else 1)

    def target(self, share, cores):
        if self.protected_limit(share, cores) == NUM_SOFT:
            return share
        return min(2 * share, 255)

    def share_before(self, cycles):
        return self.shares[-cycles] if len(self.shares) >= cycles else 64

    def protectable_now(self):
        """Soft cores that are enabled, not draining and allowed a background class."""
        return tuple(self.enabled[i] and not self.draining[i] and
                     bool(self.masks[NUM_HARD + i] & BACKGROUND_CLASSES) for i in range(NUM_SOFT))

    def protectable_before(self, cycles):
        history = self.protectable
        return history[-cycles] if len(history) >= cycles else (True,) * NUM_SOFT

    def cores_before(self, cycles):
        """Q, the protectable soft cores, as the scheduler saw them that many cycles before."""
        return sum(self.protectable_before(cycles))

    def aged(self, job):
        """Whether a background job's election key has reached the age limit."""
        key = (self.class_weight[job.cls] << self.aging_shift) + (self.cycle - job.since)
        return key >= AGE_LIMIT

    def context_ready(self, view, core, ctx):
        taken, host, job, state = view[core][ctx]
        leaving = taken and job is not None and (job.abort or (self.draining[core] and not host))
        return taken and state in (LOADED, RUNNING, SUSPENDED) and not leaving

    def background_runnable(self, view, core):
        return any(view[core][k][0] and not view[core][k][1] and self.context_ready(view, core, k)
                   for k in range(NUM_CTX))

    def credit_ahead(self, view, core):
        """Sign of the core credit after the pass that runs now."""
        credit = self.core_credit[core]
        t = self.target(self.share_before(2), self.cores_before(2))
        for taken, host, _, state in view[core]:
            if state == RUNNING:
                step = t if host else t - 256
                credit = max(-CORE_LIMIT, min(CORE_LIMIT, credit + step))
        return credit > 0

    def host_rank(self, view, core):
        taken = [t for t, _, _, _ in view[core]]
        background = any(t and not h for t, h, _, _ in view[core])
        if not any(taken):
            return 0
        if background:
            if core in self.protected_seen and self.credit_ahead(view, core):
                return 3
            return 1
        return 2

    def open(self, core):
        return self.enabled[core] and not self.draining[core]

    def check_dispatch(self, view, job_id, core, ctx):
        job = self.table.jobs.get(job_id)
        if job is None or job.state != "eligible":
            self.error(f"dispatch of job {job_id}, which is not eligible")
            return None
        if not self.open(core):
            self.error(f"dispatch of job {job_id} to closed core {core}")
        if not (self.masks[NUM_HARD + core] >> job.cls) & 1:
            self.error(f"dispatch of job {job_id} of class {job.cls} to core {core} "
                       "against its mask")
        if view[core][ctx][0]:
            self.error(f"dispatch of job {job_id} into taken context {core}.{ctx}")
        free = [k for k in range(NUM_CTX) if not view[core][k][0]]
        if free and ctx != free[0]:
            self.error(f"dispatch of job {job_id} to context {ctx} of core {core}, "
                       "not the first free")
        positive = self.credit > 0
        if job.host:
            fits = [i for i in range(NUM_SOFT) if self.open(i) and self.masks[NUM_HARD + i] & 1 and
                    not all(t for t, _, _, _ in view[i])]
            best = min(fits, key=lambda i: (self.host_rank(view, i), i)) if fits else None
            if core != best:
                self.error(f"host job {job_id} placed on core {core}, expected core {best}")
        else:
            if any(t and not h for t, h, _, _ in view[core]):
                self.error(f"background job {job_id} placed on core {core} beside a background job")
            aged = self.aged(job)
            if not positive and not aged and self.host_waiting(core):
                self.error(f"background job {job_id} placed on core {core} while host work waits "
                           f"and the credit is {self.credit}")
            for lower in range(core):
                if (self.open(lower) and (self.masks[NUM_HARD + lower] >> job.cls) & 1 and
                        not all(t for t, _, _, _ in view[lower]) and
                        not any(t and not h for t, h, _, _ in view[lower]) and
                        (positive or aged or not self.host_waiting(lower))):
                    self.error(f"background job {job_id} placed on core {core} "
                               f"ahead of core {lower}")
        return job

    def leaving(self, view):
        result = {}
        for i in range(NUM_SOFT):
            for k in range(NUM_CTX):
                taken, host, job, state = view[i][k]
                if taken and job is not None and (job.abort or (self.draining[i] and not host)):
                    if state in (LOADED, RUNNING, SUSPENDED):
                        result[(i, k)] = "yield"
                    elif state in (LOADING, FREE):
                        result[(i, k)] = "cancel"
        return result

    def background_turn(self, view, core):
        return (core in self.protected and self.credit > 0 and self.credit_ahead(view, core) and
                self.background_runnable(view, core))

    def expected_switch(self, view):
        result = []
        for i in range(NUM_SOFT):
            turn = self.background_turn(view, i)
            background = any(t and not h and s != UNLOADING for t, h, _, s in view[i])
            expected = (False, 0)
            for k in range(NUM_CTX - 1, -1, -1):
                taken, host, _, state = view[i][k]
                other = NUM_CTX - 1 - k
                if taken and host and state not in (RUNNING, UNLOADING) and background:
                    expected = (True, other if turn else k)
                resumable = (view[i][other][0] and not view[i][other][1] and
                             self.context_ready(view, i, other) and view[i][other][3] != RUNNING)
                if taken and host and state == RUNNING and resumable:
                    expected = (True, other if turn else k)
            result.append(expected)
        return result

    def next_protection(self, view):
        """Cores kept protected, lower numbers first, then grants up to the limit."""
        limit = self.protected_limit(self.share_before(1), self.cores_before(1))
        protectable = self.protectable_before(1)
        allowed = [self.credit > 0 and not self.draining[i] and protectable[i] and
                   self.background_runnable(view, i) for i in range(NUM_SOFT)]
        kept = set()
        for i in range(NUM_SOFT):
            if i in self.protected and allowed[i] and len(kept) < limit:
                kept.add(i)
        seen = set(kept)
        for i in range(NUM_SOFT):
            if i not in kept and allowed[i] and len(seen) < limit:
                seen.add(i)
        return seen

    def core_credit_step(self, view):
        t = self.target(self.share_before(1), self.cores_before(1))
        steps = []
        for i, core in enumerate(self.cores):
            if core.iteration_done and not core.iteration_host:
                steps.append(t - 256)
            elif core.iteration_done and self.background_runnable(view, i):
                steps.append(t)
            else:
                steps.append(0)
        return steps

    def credit_step(self):
        limit = 256 * self.credit_window
        delta = 0
        for core in self.cores:
            if core.iteration_done and not core.iteration_host:
                delta -= 256 - self.soft_share
            elif core.iteration_done and self.background_waited:
                delta += self.soft_share
        return delta, limit

    # one clock cycle

    async def tick(self):
        await FallingEdge(self.dut.clk)
        self.drive()
        await ReadOnly()
        dut = self.dut
        view = self.occupancy()

        # registered requests answer the state of the cycle before
        switch = [(int(dut.switch_valid.value) >> i) & 1 for i in range(NUM_SOFT)]
        switch_ctx = [(int(dut.switch_ctx.value) >> i) & 1 for i in range(NUM_SOFT)]
        yields = [(int(dut.yield_valid.value) >> i) & 1 for i in range(NUM_SOFT)]
        yield_ctx = [(int(dut.yield_ctx.value) >> i) & 1 for i in range(NUM_SOFT)]
        cancel = int(dut.cancel_req_valid.value)
        cancel_core = int(dut.cancel_req_core.value)
        cancel_ctx = int(dut.cancel_req_ctx.value)
        if self.previous is not None:
            prev_view, prev_switch, prev_leaving = self.previous
            for i in range(NUM_SOFT):
                expected = prev_switch[i]
                seen = (bool(switch[i]), switch_ctx[i] if switch[i] else 0)
                if seen != expected:
                    self.error(f"core {i} switch {seen}, expected {expected}")
                if yields[i] and prev_leaving.get((i, yield_ctx[i])) != "yield":
                    self.error(f"yield of core {i} context {yield_ctx[i]} that may stay")
            if cancel and prev_leaving.get((cancel_core, cancel_ctx)) != "cancel":
                self.error(f"cancel of core {cancel_core} context {cancel_ctx} that may stay")
        served = {(i, yield_ctx[i]): "yield" for i in range(NUM_SOFT) if yields[i]}
        if cancel:
            served[(cancel_core, cancel_ctx)] = "cancel"
        leaving = self.leaving(view)
        for key, how in leaving.items():
            first = self.leave_since.setdefault((key, how), self.cycle)
            limit = YIELD_LIMIT if how == "yield" else CANCEL_LIMIT
            if served.get(key) == how:
                self.leave_since[(key, how)] = self.cycle
            elif self.cycle - first > limit:
                self.error(f"core {key[0]} context {key[1]} waits {self.cycle - first} cycles "
                           f"for a {how}")
                self.leave_since[(key, how)] = self.cycle
        for key in list(self.leave_since):
            if leaving.get(key[0]) != key[1]:
                del self.leave_since[key]

        # credits of the model against the design
        seen_credit = dut.u_soft.u_credit.credit.value.to_signed()
        if seen_credit != self.credit:
            self.error(f"credit {seen_credit}, expected {self.credit}")
        for i in range(NUM_SOFT):
            seen_core = dut.u_soft.u_credit.core_credit[i].value.to_signed()
            if seen_core != self.core_credit[i]:
                self.error(f"core {i} credit {seen_core}, expected {self.core_credit[i]}")
        seen_protect = {i for i in range(NUM_SOFT) if (int(dut.u_soft.protect.value) >> i) & 1}
        if seen_protect != self.protected:
            self.error(f"protected cores {sorted(seen_protect)}, expected {sorted(self.protected)}")

        # dispatch pending: a dispatch not yet seen at the generator or the core
        pending = int(dut.dispatch_pending.value) >> NUM_HARD
        for i in range(NUM_SOFT):
            expected = any(core == i for core, _ in self.placed)
            if bool((pending >> i) & 1) != expected:
                self.error(f"dispatch_pending of soft core {i} is {(pending >> i) & 1}")

        # a protection granted in this cycle ranks ahead of the placement of the same cycle
        protected_next = self.next_protection(view)
        self.protected_seen = protected_next

        # the placement rules judge the pick; the port carries the pick of the cycle before
        port = None
        if int(dut.soft_dispatch_valid.value):
            port = (int(dut.soft_dispatch_job.value), int(dut.soft_dispatch_core.value),
                    int(dut.soft_dispatch_ctx.value))
        if port != self.last_pick:
            self.error(f"soft dispatch {port} at the port, picked {self.last_pick}")
        self.last_pick = None
        dispatch = None
        if int(dut.u_soft.pick_valid.value):
            job_id = int(dut.u_soft.pick_job.value)
            core = int(dut.u_soft.pick_core.value)
            ctx = int(dut.u_soft.pick_ctx.value)
            self.last_pick = (job_id, core, ctx)
            job = self.check_dispatch(view, job_id, core, ctx)
            if job is not None:
                dispatch = (job, core, ctx)
                self.dispatches.append((self.cycle, job_id, core, ctx, job.host, self.credit))

        for i in range(NUM_SOFT):
            if switch[i]:
                self.switches.append((self.cycle, i, switch_ctx[i]))

        expected_switch = self.expected_switch(view)
        background_now = self.background_waiting()

        # credits: pulses of this cycle, waiting state of the cycle before
        delta, _ = self.credit_step()
        self.credit_steps.append(delta)
        self.core_steps.append(self.core_credit_step(view))
        if len(self.credit_steps) >= CREDIT_LATENCY:
            step = self.credit_steps[-CREDIT_LATENCY]
            limit = 256 * self.credit_window
            self.credit = max(-limit, min(limit, self.credit + step))
            for i, core_step in enumerate(self.core_steps[-CREDIT_LATENCY]):
                self.core_credit[i] = max(-CORE_LIMIT, min(CORE_LIMIT,
                                                           self.core_credit[i] + core_step))
        self.background_waited = background_now
        self.shares.append(self.soft_share)
        del self.shares[:-4]
        self.protectable.append(self.protectable_now())
        del self.protectable[:-4]
        del self.core_steps[:-4]

        # state of the next cycle
        cycle = self.cycle
        for key in list(self.placed):
            i, k = key
            if self.generator.pending[i][k] or self.cores[i].ctx[k].state != FREE:
                del self.placed[key]
        if dispatch is not None:
            job, core, ctx = dispatch
            self.table.dispatch(job, core, ctx, cycle)
            self.placed[(core, ctx)] = (job, cycle)
        for i, core in enumerate(self.cores):
            core.control(switch[i], switch_ctx[i], yields[i], yield_ctx[i])
        if cancel:
            self.generator.cancel_request(cancel_core, cancel_ctx, cycle)
        self.generator.step(cycle)
        for core in self.cores:
            core.step(cycle)
        self.generator.advance()
        self.table.step(cycle + 1)
        self.protected = protected_next
        self.previous = (view, expected_switch, leaving)
        self.cycle += 1
        self.after_cycle()

    def after_cycle(self):
        """Drains end when the core holds nothing, as the configuration manager does."""
        for i in range(NUM_SOFT):
            if self.draining[i]:
                busy = any(c.state != FREE for c in self.cores[i].ctx)
                busy |= any(self.generator.pending[i])
                busy |= any(core == i for core, _ in self.placed)
                if not busy:
                    self.draining[i] = False

    async def run(self, cycles):
        for _ in range(cycles):
            await self.tick()

    async def run_until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await self.tick()
        self.error(f"{what} not reached within {limit} cycles (protected {sorted(self.protected)}, "
                   f"credit {self.credit}, core credits {self.core_credit})")

    def submit(self, job_id, cls, iterations, deadline=None, delay=0):
        job = Job(job_id, cls, self.cycle + 10000 if deadline is None else deadline, iterations)
        self.table.add(job, self.cycle, delay)
        return job

    def placement_of(self, job):
        return job.placements[-1][1] if job.placements else None

    def finish(self):
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"
