import collections

import numpy as np
from cocotb.triggers import RisingEdge

from kyl_model import block, soft
from kyl_model.block import CoreStatusModel, STEP_SOFT, predict_core_status

import kyl_cover
from aging import ELECTION, fill_cycles, load_cycles
from sched_env import HARD_CORES, SchedBench, sched_word0

SOFT_CORES = 2
FIRST_SOFT = HARD_CORES

CTX_FREE = 0
CTX_LOADING = 1
CTX_LOADED = 2
CTX_RUNNING = 3
CTX_SUSPENDED = 4
CTX_UNLOADING = 5
CTX_NAMES = {0: "free", 1: "loading", 2: "loaded", 3: "running", 4: "suspended", 5: "unloading"}

# the escalated host start bound of the soft pool, as stated for the production profile
START_BOUND = 1000

# admission is seen by the testbench a cycle or two away from the job table's own time
DEADLINE_SLACK = 2

# a launch dispatched just before a drain can wait behind other loads before its first column
SOFT_DRAIN_LATENCY = 600

# a switch or yield already requested when the drain began
CONTROL_SLACK = 12


def pass_cycles(profile):
    """Bound of the soft-core document on the cycles from the start of a pass to its
    iteration_done, for a soft list of C circulants in n layers of largest degree D."""
    layers = degree = run = 0
    for last in profile.soft_last_flags():
        run += 1
        if last:
            layers += 1
            degree = max(degree, run)
            run = 0
    return profile.soft_count + layers * (degree + 8) + 3


class DrainModel:
    """Mixes the core-status prediction into whichever block model is used."""

    def __init__(self, model, latency):
        self.model = model
        self.status = CoreStatusModel(latency)
        self.cycle = 0
        read, apply, reset = model.reg_read, model.apply_write, model.reset

        def reg_read(address, seen=None):
            predicted = predict_core_status(model, self.status, address, self.cycle)
            if predicted is not None:
                return predicted, None
            return read(address, seen=seen)

        def apply_write(address, data):
            apply(address, data)
            if address == block.REG_CORE_ENABLE:
                self.status.enable_written(data, self.cycle)
            elif address == block.REG_IRQ_STATUS:
                self.status.irq_written(data, self.cycle)

        def model_reset():
            reset()
            self.status.reset(self.cycle)

        model.reg_read = reg_read
        model.apply_write = apply_write
        model.reset = model_reset


class ContextView:
    __slots__ = ("state", "job", "host")

    def __init__(self, state=CTX_FREE, job=None, host=False):
        self.state = state
        self.job = job
        self.host = host

    def holds(self):
        return self.state != CTX_FREE


class DrainBench(SchedBench):
    """The scheduling bench with the soft pool's probes, the drain and core-status prediction,
    and the protocol checks of the soft pool."""

    def __init__(self, dut, seed, hard_latency=2000, **kwargs):
        super().__init__(dut, seed, **kwargs)
        latency = [hard_latency] * HARD_CORES + [SOFT_DRAIN_LATENCY] * SOFT_CORES
        self.drain_model = DrainModel(self.model, latency)
        self.probes = None
        self.contexts = [[ContextView(), ContextView()] for _ in range(SOFT_CORES)]
        self.eligible = 0
        self.eligible_since = {}
        self.start_delays = []
        self.start_excluded = 0
        self.start_released = 0
        self.host_kept = {}
        self.soft_runs = collections.Counter()
        self.iterations = [collections.Counter() for _ in range(SOFT_CORES)]
        self.iteration_cycles = [[] for _ in range(SOFT_CORES)]
        self.state_history = []
        self.drain_start = {}
        self.soft_jobs = set()
        self.offline_seen = {}
        self.last_raw = None
        self.held_mask = 0
        self.scene_check = None
        self.scene_result = None
        self.credit_high = 0
        self.core_high = [0] * SOFT_CORES
        self.settings = [(0, 64, SOFT_CORES)]
        self.background_waits = False
        self.background_seen = None
        self.longest_pass = 0
        self.on_submit.append(self.note_profile)

    async def reset(self, *args, **kwargs):
        await super().reset(*args, **kwargs)
        self.drain_start.clear()
        self.offline_seen.clear()
        self.host_kept.clear()
        self.eligible_since.clear()
        self.credit_high = 0
        self.core_high = [0] * SOFT_CORES
        self.settings.append((self.cycle, 64, SOFT_CORES))
        self.background_seen = None

    def note_profile(self, sub, kind, job):
        if kind == "admitted" and job is not None and job.profile is not None:
            self.longest_pass = max(self.longest_pass, pass_cycles(job.profile))

    def start_bound(self, job_id):
        """B of the start bound for a host job: E plus the longest of a pass of any profile
        admitted so far, the job's load and its schedule-cache fill. The small profiles of these
        tests give far less than the 1,000 cycles stated for the production profile."""
        job = self.model.jobs.get(job_id)
        if job is None or job.profile is None or not self.longest_pass:
            return START_BOUND
        return min(START_BOUND, ELECTION + max(self.longest_pass, load_cycles(job.profile),
                                                fill_cycles(job.profile)))

    # probes

    def complete_submission(self, fields):
        # the soft pool's pages are chosen for the budget of the testbench's submissions, not the
        # budget of 1 that keeps the hard-pool tests off the soft pool
        fields.setdefault("iter_budget", 10)
        return super().complete_submission(fields)
    def find_probes(self):
        dut = self.dut
        try:
            probes = dict(eligible=dut.soft_eligible, cores=[])
            for index in range(SOFT_CORES):
                core = dut.g_soft[index].u_core
                probes["cores"].append(dict(state=core.ctx_state, job=core.ctx_job,
                                            host=core.ctx_host,
                                            iteration=core.iteration_done,
                                            iteration_host=core.iteration_host))
        except (AttributeError, IndexError, KeyError) as error:
            return None, f"{error!r}"
        return probes, None

    def require_probes(self):
        """The soft pool's probes; a test that needs them fails when they are missing."""
        if self.probes is None:
            self.probes, reason = self.find_probes()
            if self.probes is None:
                self.error(f"the soft pool's probes are missing from kyl_top ({reason}), so no "
                           f"soft-pool check can run")
                raise block_error(self.errors)
        return self.probes

    @staticmethod
    def element(handle, index, width):
        """Element index of a packed or unpacked array probe."""
        value = handle.value
        if isinstance(value, (list, tuple)):
            element = value[index]
            return int(element) if element.is_resolvable else 0
        if not value.is_resolvable:
            return 0
        return (int(value) >> (width * index)) & ((1 << width) - 1)

    @staticmethod
    def raw(handle):
        value = handle.value
        if isinstance(value, (list, tuple)):
            return tuple(str(element) for element in value)
        return str(value)

    @staticmethod
    def vector(handle):
        """A packed vector or an unpacked array of bits as one integer, bit i for element i."""
        value = handle.value
        if isinstance(value, (list, tuple)):
            word = 0
            for index, bit in enumerate(value):
                if bit.is_resolvable and int(bit):
                    word |= 1 << index
            return word
        return int(value) if value.is_resolvable else 0

    async def start(self):
        await super().start()
        self.probes, _ = self.find_probes()

    def sample(self):
        self.drain_model.cycle = self.cycle
        super().sample()
        if self.probes is not None:
            self.watch_soft_pool()
            if self.eligible_since:
                self.check_waiting_hosts(self.cycle)

    # soft-pool checks from the probes
    def watch_soft_pool(self):
        cycle = self.cycle
        eligible = self.vector(self.probes["eligible"])
        rising = eligible & ~self.eligible
        if eligible != self.eligible:
            self.background_waits = any(job_id in self.model.jobs and
                                        not self.model.jobs[job_id].host
                                        for job_id in bits_of(eligible))
        if self.background_waits:
            self.background_seen = cycle
        self.eligible = eligible
        raw = tuple((self.raw(core["state"]), self.raw(core["job"]), self.raw(core["host"]))
                    for core in self.probes["cores"])
        for index, core in enumerate(self.probes["cores"]):
            if self.high_handle(core["iteration"]):
                running = [view for view in self.contexts[index] if view.state == CTX_RUNNING]
                if running:
                    self.iterations[index][running[0].job] += 1
                    self.iteration_cycles[index].append((cycle, running[0].job))
                host = self.high_handle(core["iteration_host"])
                self.count_credit(cycle, host)
                background = any(self.element(core["state"], ctx, 3) != CTX_FREE and
                                 not self.element(core["host"], ctx, 1) for ctx in range(2))
                background |= any(view.holds() and not view.host for view in self.contexts[index])
                self.count_core_credit(cycle, index, host, background)

        # most cycles change nothing that the checks below look at
        if raw == self.last_raw and not eligible & self.held_mask:
            for index, row in enumerate(self.contexts):
                self.drain_model.status.busy(FIRST_SOFT + index,
                                             any(view.holds() for view in row), cycle)
            if rising:
                self.host_eligibility(rising, self.contexts, cycle)
            return
        self.last_raw = raw
        views = []
        for index, core in enumerate(self.probes["cores"]):
            row = []
            for ctx in range(2):
                state = self.element(core["state"], ctx, 3)
                job = self.element(core["job"], ctx, 7)
                host = bool(self.element(core["host"], ctx, 1))
                row.append(ContextView(state, job if state != CTX_FREE else None, host))
            views.append(row)

        holders = collections.defaultdict(list)
        for index, row in enumerate(views):
            core_number = FIRST_SOFT + index
            background = [view for view in row if view.holds() and not view.host]
            running = [view for view in row if view.state == CTX_RUNNING]
            if len(background) > 1:
                self.error(f"soft core {index} holds two background contexts "
                           f"(jobs {[v.job for v in background]})")
            if len(running) > 1:
                self.error(f"soft core {index} runs two contexts")
            for ctx, view in enumerate(row):
                old = self.contexts[index][ctx]
                if view.holds():
                    holders[view.job].append((index, ctx))
                    self.soft_jobs.add(view.job)
                    if view.state != CTX_UNLOADING and eligible >> view.job & 1:
                        self.error(f"job {view.job} is soft-eligible while it is "
                                   f"{CTX_NAMES.get(view.state, view.state)} in soft core "
                                   f"{index} context {ctx}")
                    job = self.model.jobs.get(view.job)
                    if job is None:
                        self.error(f"soft core {index} context {ctx} holds job {view.job}, which "
                                   f"is not live")
                    elif job.host != view.host:
                        self.error(f"soft core {index} context {ctx} marks job {view.job} "
                                   f"{'host' if view.host else 'background'}")
                self.context_changed(index, ctx, old, view, cycle)
            holding = any(view.holds() for view in row)
            self.drain_model.status.busy(core_number, holding, cycle)
        for job, places in holders.items():
            if len(places) > 1:
                self.error(f"job {job} is held by soft contexts {places} at once")
        self.contexts = views
        self.held_mask = sum(1 << job for job, places in holders.items()
                             if any(views[core][ctx].state != CTX_UNLOADING
                                    for core, ctx in places))

        self.host_eligibility(rising, views, cycle)

    def high_handle(self, handle):
        value = handle.value
        return value.is_resolvable and bool(int(value))

    def context_changed(self, core, ctx, old, new, cycle):
        if (old.state, old.job) == (new.state, new.job):
            return
        self.state_history.append((cycle, core, ctx, new.state, new.job, new.host))
        kyl_cover.context_state(core, ctx, new.state, new.job)
        if old.state == CTX_FREE and core in self.offline_seen:
            self.error(f"soft core {core}, offline since cycle {self.offline_seen[core]}, took "
                       f"job {new.job}")
        drain = self.drain_start.get(core)
        if new.state == CTX_LOADING and old.state == CTX_FREE and drain is not None and \
                cycle > drain + SOFT_DRAIN_LATENCY:
            self.error(f"soft core {core}, draining since cycle {drain}, began loading job "
                       f"{new.job}")
        if new.state == CTX_RUNNING and old.state != CTX_RUNNING:
            self.soft_runs[new.job] += 1
            if drain is not None and not new.host and cycle > drain + CONTROL_SLACK:
                self.error(f"soft core {core}, draining since cycle {drain}, started background "
                           f"job {new.job}")
            since = self.eligible_since.pop(new.job, None)
            if since is not None and since[1]:
                delay = cycle - since[0]
                self.start_delays.append((delay, new.job, since[2]))
                bound = self.start_bound(new.job)
                if delay > bound:
                    self.error(f"host job {new.job} ran {delay} cycles after it became "
                               f"soft-eligible, bound {bound}")
        if drain is not None and new.host and new.state != CTX_FREE:
            self.keep_host(new.job, core)

    def host_eligibility(self, rising, views, cycle):
        """Start the clock of each host job that becomes soft-eligible. The bound applies when
        the waiting host jobs do not outnumber the enabled soft cores that hold no host work,
        because a host job queued behind another host decode waits for a whole decode."""
        if not rising:
            return
        waiting = self.waiting_hosts()
        limit = self.host_places(views)
        for job_id in range(block.NUM_JOBS):
            if not rising >> job_id & 1:
                continue
            job = self.model.jobs.get(job_id)
            kept = self.host_kept.pop(job_id, None)
            if kept is not None and job is not None and len(job.steps) == kept[1]:
                self.error(f"host job {job_id}, kept by draining soft core {kept[0]}, became "
                           f"soft-eligible again with no new read")
            if job is None or not job.host:
                continue
            applies = len(waiting) <= limit
            if not applies:
                self.start_excluded += 1
            self.eligible_since[job_id] = [cycle, applies, self.sched_fields()[0]]
        self.judge_waiting_hosts(views)

    def waiting_hosts(self):
        return [job_id for job_id in range(block.NUM_JOBS)
                if self.eligible >> job_id & 1 and job_id in self.model.jobs and
                self.model.jobs[job_id].host]

    def host_places(self, views):
        """Soft cores where a host job placed now starts within an iteration: enabled, not
        draining and holding no host work."""
        enable = self.model.regs[block.REG_CORE_ENABLE]
        free = sum(1 for index, row in enumerate(views)
                   if enable >> (FIRST_SOFT + index) & 1 and
                   index not in self.drain_start and
                   not any(view.holds() and view.host for view in row))

        # a host job whose eligibility fell is on a core before its context shows it
        held = {view.job for row in views for view in row if view.holds()}
        free -= sum(1 for job_id, entry in self.eligible_since.items()
                    if not self.eligible >> job_id & 1 and job_id not in held)

        # while the credit can be positive up to P cores can be protected, and a host job
        # placed on one whose core credit is still positive waits for it (rank 3)
        return free - self.rank3_cores(views)

    def rank3_cores(self, views):
        """The most soft cores, among those counted as places, that can be at rank 3 of the
        soft-pool placement: a protected core with D' above 0. A core without a background job
        counts as well, because with positive credit a background job takes it first and the
        core keeps its credit."""
        if self.credit_high <= 0:
            return 0
        enable = self.model.regs[block.REG_CORE_ENABLE]
        settings = self.settings_near(self.cycle)
        limit = max(block.protected_limit(share, cores) for share, cores in settings)
        target = max(block.core_target(share, cores) for share, cores in settings)
        protectable = self.protectable()
        candidates = sum(1 for index, row in enumerate(views)
                         if enable >> (FIRST_SOFT + index) & 1 and
                         index not in self.drain_start and index in protectable and
                         not any(view.holds() and view.host for view in row) and
                         self.core_high[index] + target > 0)
        return min(limit, candidates)

    def settings_near(self, cycle):
        """(share, Q) of every setting in force within CONTROL_SLACK cycles before a cycle."""
        found = {self.settings[-1][1:]}
        for when, share, cores in reversed(self.settings):
            found.add((share, cores))
            if when < cycle - CONTROL_SLACK:
                break
        return found

    def sched_fields(self):
        table = self.model.tables[block.TABLE_SCHED]
        fields = block.SCHED0.unpack(table.words[table.current][0])
        return fields["soft_share"], fields["credit_window"]

    def protectable(self):
        """Soft cores that are enabled, not draining and allowed a background class."""
        table = self.model.tables[block.TABLE_SCHED]
        draining = sum(1 << (FIRST_SOFT + index) for index in self.drain_start)
        return block.protectable_cores(table.words[table.current][1],
                                       self.model.regs[block.REG_CORE_ENABLE], draining)

    def note_setting(self, cycle):
        """Keep the share and Q in force from a cycle, for the steps of the core credits."""
        setting = (self.sched_fields()[0], len(self.protectable()))
        if setting != self.settings[-1][1:]:
            self.settings.append((cycle,) + setting)

    def count_core_credit(self, cycle, core, host, background):
        """Keep an upper bound of the core credit D_k, taking each change at the pulse. A host
        iteration adds t when the core held a background context in the cycle of the pulse or
        the one before, and a pulse just after a commit takes the larger step of the two tables."""
        if host and not background:
            return
        self.core_high[core] = max(block.core_step(self.core_high[core], share, host, cores)
                                   for share, cores in self.settings_near(cycle))

    def count_credit(self, cycle, host):
        """Keep an upper bound of the share credit. A host iteration adds the share when a
        background job was soft-eligible in the three cycles before its pulse, and every change
        is taken at the pulse rather than two cycles later."""
        share, window = self.sched_fields()
        before = self.credit_high
        if not host:
            self.credit_high -= 256 - share
        elif self.background_seen is not None and cycle - self.background_seen <= 3:
            self.credit_high += share
        self.credit_high = max(-256 * window, min(256 * window, self.credit_high))
        if before <= 0 < self.credit_high:
            self.judge_waiting_hosts(self.contexts)

    def judge_waiting_hosts(self, views):
        """Release a waiting host job from the bound once the host jobs that can be placed
        ahead of it, itself included, outnumber the places left. A drain takes places away,
        and a later host job with an earlier deadline goes ahead in the host election."""
        if not self.eligible_since:
            return
        waiting = self.waiting_hosts()
        limit = self.host_places(views)
        if len(waiting) <= limit:
            return
        for job_id, entry in self.eligible_since.items():
            if not entry[1] or job_id not in waiting:
                continue
            ahead = [other for other in waiting
                     if other == job_id or other not in self.eligible_since or
                     self.eligible_since[other][0] <= entry[0] or
                     self.deadline_of(other) <= self.deadline_of(job_id) + DEADLINE_SLACK]
            if len(ahead) > limit:
                entry[1] = False
                self.start_released += 1

    def deadline_of(self, job_id):
        job = self.model.jobs[job_id]
        return job.admit_cycle + job.sub["deadline"]

    def check_waiting_hosts(self, cycle):
        for job_id, entry in self.eligible_since.items():
            if entry[1] and cycle - entry[0] > self.start_bound(job_id):
                entry[1] = False
                self.error(f"host job {job_id} has not started {self.start_bound(job_id)} cycles "
                           f"after it became soft-eligible")

    def keep_host(self, job_id, core):
        """A host job that a draining core holds must finish its decode there; after that decode
        it may become soft-eligible again only for a later step, after a new read."""
        job = self.model.jobs.get(job_id)
        if job is not None and job_id not in self.host_kept:
            self.host_kept[job_id] = (core, len(job.steps))

    def job_completed_on_soft(self, job):
        self.host_kept.pop(job.id, None)
        self.eligible_since.pop(job.id, None)

    # drains of soft cores, judged by the probes
    def drain_started(self, cores, cycle):
        for core in cores:
            if core >= FIRST_SOFT:
                self.drain_start[core - FIRST_SOFT] = cycle
                kyl_cover.drain(self.cover, [(view.state, view.job, view.host)
                                             for view in self.contexts[core - FIRST_SOFT]])
                for view in self.contexts[core - FIRST_SOFT]:
                    if view.holds() and view.host:
                        self.keep_host(view.job, core - FIRST_SOFT)
        self.judge_waiting_hosts(self.contexts)

    def drain_ended(self, cores):
        for core in cores:
            if core >= FIRST_SOFT:
                self.drain_start.pop(core - FIRST_SOFT, None)
                self.offline_seen.pop(core - FIRST_SOFT, None)

    def apb_completed(self, access):
        before = self.model.regs[block.REG_CORE_ENABLE]
        super().apb_completed(access)
        if access["write"] and not access["slverr"] and access["addr"] == block.REG_CORE_ENABLE:
            # the probes still hold the cycle before the write completes
            if self.scene_check is not None:
                self.scene_result = bool(self.scene_check(self))
                self.scene_check = None
            after = self.model.regs[block.REG_CORE_ENABLE]
            cleared = [c for c in range(8) if before >> c & 1 and not after >> c & 1]
            restored = [c for c in range(8) if after >> c & 1 and not before >> c & 1]
            self.drain_started(cleared, access["cycle"])
            self.drain_ended(restored)
        if access["write"] and not access["slverr"] and \
                access["addr"] in (block.REG_COMMIT, block.REG_CORE_ENABLE):
            self.note_setting(access["cycle"])
        if access["write"] and not access["slverr"] and access["addr"] == block.REG_COMMIT:
            window = self.sched_fields()[1]
            self.credit_high = max(-256 * window, min(256 * window, self.credit_high))
            self.judge_waiting_hosts(self.contexts)
        if not access["write"] and not access["slverr"] and \
                access["addr"] == block.REG_CORE_STATUS:
            enable = self.model.regs[block.REG_CORE_ENABLE]
            for index in range(SOFT_CORES):
                core = FIRST_SOFT + index
                if not enable >> core & 1 and not access["rdata"] >> core & 1:
                    self.offline_seen.setdefault(index, access["cycle"])

    def completion_seen(self, record, where):
        job = self.model.jobs.get(record["job"])
        super().completion_seen(record, where)
        if job is not None:
            self.job_completed_on_soft(job)

    def describe(self, job):
        """Where a live job stands, for failure messages."""
        where = self.context_of(job.id)
        last = job.steps[-1] if job.steps else None
        return (f"job {job.id} class {job.sub['job_class']} step {job.step} done {job.done}, "
                f"{len(job.steps)} reads, last requested at "
                f"{last.request_cycle if last else None} and in at "
                f"{last.read_in_cycle if last else None}, soft-eligible "
                f"{bool(self.eligible >> job.id & 1)}, context "
                f"{(where[0], where[1], CTX_NAMES[where[2].state]) if where else None}")

    async def wait_bank_free(self, table_id, bank, limit=100_000):
        """As the scheduling bench, with four times the patience because soft decodes keep jobs
        longer, and the jobs still bound named on a time-out."""
        limit *= 4
        start = self.cycle
        while self.model.refcount_of(table_id, bank):
            if self.cycle - start > limit:
                bound = [job for job in self.model.jobs.values()
                         if job.reject_reason is None and job.sub["profile"] == table_id and
                         job.binding.profile_bank == bank] if table_id < 4 else []
                self.error(f"waited {limit} cycles for table {table_id} bank {bank} to lose its "
                           f"references; still bound: " +
                           "; ".join(self.describe(job) for job in bound[:4]))
                raise block_error(self.errors)
            await RisingEdge(self.dut.clk)

    # status registers
    async def read_core_status(self):
        return await self.read(block.REG_CORE_STATUS)

    async def wait_settled(self, limit=20_000):
        await self.wait_for(lambda: self.drain_model.status.settled(self.cycle), limit,
                            "every drain to settle")

    def context_of(self, job_id):
        for index, row in enumerate(self.contexts):
            for ctx, view in enumerate(row):
                if view.holds() and view.job == job_id:
                    return index, ctx, view
        return None

    def report(self):
        delays = sorted(d for d, _, _ in self.start_delays)
        by_share = collections.defaultdict(list)
        for delay, _, share in self.start_delays:
            by_share[share].append(delay)
        self.log.info("soft pool: %d soft jobs, %d host starts checked (worst %s; by share at "
                      "eligibility %s), %d excluded at eligibility and %d released while "
                      "waiting, %d contexts changes", len(self.soft_jobs), len(delays),
                      delays[-1] if delays else None,
                      ", ".join(f"{share}: {len(values)} (worst {max(values)})"
                                for share, values in sorted(by_share.items())) or "none",
                      self.start_excluded, self.start_released, len(self.state_history))


def bits_of(vector):
    while vector:
        low = vector & -vector
        yield low.bit_length() - 1
        vector ^= low


def block_error(errors):
    from bench import BenchError
    return BenchError("\n".join(errors))


def soft_sched(bench, share=0, window=16, weights=(0, 32, 16, 8), masks=None):
    word0 = sched_word0(weights=weights, soft_share=share, credit_window=window)
    return bench.set_sched(word0=word0, masks=masks)


def bound_llr_map(bench, job):
    words = bench.model.tables[block.TABLE_LLR].words[job.binding.llr_bank]
    return soft.LlrMap.from_word(words.get(job.sub["llr_map"], 0))


def soft_page(bench, soft_ok=True, rber=None, faults=None, min_iterations=0, tries=40):
    """A page made at admission for the job's bound code and LLR map whose first read fails
    the hard decode; with soft_ok its one-sense soft decode ends ok, else it fails too."""
    def make(job):
        rate = rber if rber is not None else (SOFT_OK_RATE if soft_ok else SOFT_FAIL_RATE)
        return failing_page(bench, job.profile, rber=rate, soft_ok=soft_ok,
                            llr=bound_llr_map(bench, job), budget=job.sub["iter_budget"],
                            min_iterations=min_iterations, tries=tries)
    return bench.lazy_page(make, faults=faults)


# raw bit error rates of the small codes at which the hard decode fails and the one-sense soft
# decode mostly ends ok, or mostly fails
SOFT_OK_RATE = 0.02
SOFT_FAIL_RATE = 0.08


def failing_page(bench, profile, rber=0.08, soft_ok=True, tries=40, llr=None, budget=30,
                 min_iterations=0):
    """A codeword and first read with a failing hard decode and a soft decode that ends ok or
    fails, as asked. Pages are checked with the models before use."""
    llr_map = llr or soft.LlrMap([7, -7], [7, 5, 3, 1, -1, -3, -5, -7])
    from kyl_model import hard
    import codes
    outcomes = {"hard ok": 0, "soft ok": 0, "soft failed": 0, "too short": 0}
    for _ in range(tries):
        user = bench.nprng.integers(0, 256, profile.user_bytes, dtype=np.uint8).tobytes()
        meta = bench.nprng.integers(0, 256, profile.meta_bytes, dtype=np.uint8).tobytes()
        x = codes.encode(profile, user, meta)
        y = codes.flip_at_rate(x, rber, bench.nprng)
        if hard.decode(profile, y).success:
            outcomes["hard ok"] += 1
            continue
        result = soft.decode_fixed(profile, llr_map.map_one(y), budget)
        good = bool(result.success and np.array_equal(result.x, x))
        outcomes["soft ok" if good else "soft failed"] += 1
        if good == soft_ok:
            if result.iterations >= min_iterations:
                return x, y, user, meta
            outcomes["too short"] += 1
    raise AssertionError(f"no page in {tries} tries with a failing hard decode and a soft decode "
                         f"that {'ends ok' if soft_ok else 'fails'} on {profile.name} at {rber}, "
                         f"budget {budget}, map {llr_map.one_sense}: {outcomes}")


LLR_MAPS = [
    {m: ([7, -7], [7, 5, 3, 1, -1, -3, -5, -7]) for m in range(8)},
    {m: ([6, -6], [7, 4, 2, 1, -1, -2, -4, -7]) for m in range(8)},
]


async def setup_pool(bench, profiles, retry=None, share=0, enable=0xFF, epoch=0x33):
    """Profiles, retry lists, LLR maps and a scheduling table with the given soft share, and
    the drain interrupt enabled."""
    await bench.write(block.REG_EPOCH, epoch)
    for index, profile in profiles.items():
        await bench.load_profile(index, profile)
    await bench.load_retry(retry or {})
    await bench.load_llr(LLR_MAPS[0])
    await soft_sched(bench, share=share)
    await bench.write(block.REG_IRQ_ENABLE, block.DRAIN_BIT)
    if enable != 0xFF:
        await bench.write(block.REG_CORE_ENABLE, enable)


async def set_enable(bench, value):
    await bench.write(block.REG_CORE_ENABLE, value)
    return bench.apb_log[-1]["cycle"]


async def wait_offline(bench, cores, limit=20_000):
    """Poll CORE_STATUS, each read checked by the model, until these cores read offline."""
    start = bench.cycle
    while True:
        value = await bench.read(block.REG_CORE_STATUS)
        if value is not None and not any(value >> core & 1 for core in cores):
            return bench.apb_log[-1]["cycle"]
        if bench.cycle - start > limit:
            bench.error(f"cores {cores} still online {limit} cycles into their drain "
                        f"(CORE_STATUS {value:#06x})")
            return None
        await bench.cycles(bench.rng.randint(4, 30))


async def wait_context(bench, predicate, limit, what):
    """Wait for a soft-pool state seen by the probes; predicate takes the bench."""
    bench.require_probes()
    await bench.wait_for(lambda: predicate(bench), limit, what)


def find_context(bench, core, state=None, host=None, job=None):
    for ctx, view in enumerate(bench.contexts[core]):
        if not view.holds():
            continue
        if state is not None and view.state != state:
            continue
        if host is not None and view.host != host:
            continue
        if job is not None and view.job != job:
            continue
        return ctx, view
    return None


def cores_of_job(bench, job_id, after=0):
    """Soft cores that held the job at some cycle after the given one."""
    return {core for cycle, core, _, state, held, _ in bench.state_history
            if cycle > after and held == job_id and state != CTX_FREE}
