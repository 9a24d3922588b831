import collections
import os

HITS_FILE = "cover_points.txt"

_written = set()


def current_test():
    # the regression manager is not public, so a test name that cannot be read is written as "?"
    try:
        import cocotb.regression
        return cocotb.regression._manager_inst._test.fullname
    except (AttributeError, ImportError):
        return "?"


def hit(point):
    """Note a cover point as reached by the running test, once per test and simulation."""
    test = current_test()
    if (test, point) in _written:
        return
    _written.add((test, point))
    folder = os.environ.get("KYL_TEST_DIR")
    if not folder:
        return
    with open(os.path.join(folder, HITS_FILE), "a") as hits:
        hits.write(f"{test}\t{point}\n")


class Recorder(collections.Counter):
    """A counter of cover points whose first count in a test is written to the result folder."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        suspended.clear()
        completed_at.clear()

    def __setitem__(self, point, count):
        if count > 0:
            hit(point)
        super().__setitem__(point, count)


# points taken from the completions that the top-level benches compare

def ladder_steps(job, soft_step):
    """The ladder steps that a completed job went through, by the model's step records."""
    for record in job.steps:
        if record.read_error:
            continue
        if record.step == soft_step:
            if record.soft is not None:
                yield "soft attempt"
            continue
        where = "first read" if record.step == 0 else "re-read"
        if record.decode is not None:
            yield f"{where}, hard"
        if record.soft is not None:
            yield f"{where}, one-sense"


def completion(cover, job, soft_step, commit_cycles=()):
    """Points of a completion that matched the model in every field."""
    klass = job.sub.get("job_class")
    completed_at[job.id] = job.complete_cycle
    rereads = [record for record in job.steps if 0 < record.step < soft_step]
    if len(rereads) >= 15:
        cover["15 re-reads of one job"] += 1
    if job.admit_cycle in commit_cycles:
        cover["submission in the cycle of a commit"] += 1
    if job.admit_cycle - 1 in commit_cycles:
        cover["submission in the cycle after a commit"] += 1
    # the model decodes a read when it arrives, so an aborted job may not have run its decodes
    if not job.abort_requested:
        for step in ladder_steps(job, soft_step):
            cover[f"class {klass} at {step}"] += 1
        for record in job.steps:
            for output in record.outputs:
                check = getattr(output, "check", None)
                if check is not None and not check.crc_ok:
                    cover["zero syndrome with a bad CRC"] += 1
    if getattr(job, "aborted_before_reread", False) and job.steps[-1].read_in_cycle is not None:
        cover["re-read data after the abort of its job"] += 1


def watch_aborts(model, soft_step):
    """Mark a job aborted while the packet of one of its re-reads is outstanding."""
    abort = model.abort

    def marked_abort(job):
        if job.steps and 0 < job.steps[-1].step < soft_step and \
                job.steps[-1].read_in_cycle is None:
            job.aborted_before_reread = True
        abort(job)

    model.abort = marked_abort


def admitted(cover, model, live_limit, sub, kind, cycle):
    if len(model.jobs) >= live_limit:
        cover["every job id live"] += 1
    if kind == "admitted" and cycle - completed_at.get(sub["job"], -10) <= 2:
        cover["id admitted again within two cycles of its completion"] += 1


# points read from APB transfers that matched the model

TABLE_NAMES = {0: "profile", 1: "profile", 2: "profile", 3: "profile", 4: "LLR-map", 5: "retry",
               6: "scheduling"}


def apb_write(cover, address, data, refusal, refused, block):
    if refused and refusal and address == block.REG_TBL_DATA2:
        cover[f"table store refused: {refusal}"] += 1
    if not refused and address == block.REG_COMMIT and suspended:
        cover[f"{TABLE_NAMES.get(data & 7, 'other')} commit while a job is suspended"] += 1


def apb_read(cover, model, address, rdata, block):
    regs = model.regs
    if address == block.REG_SLOT_STATUS:
        if rdata >> 16 & 0x7F and rdata >> 16 & 0x7F >= regs[block.REG_SLOT_QUOTA] & 0x7F:
            cover["background slots at the quota"] += 1
        if rdata & 0x7F == 0:
            cover["every slot held"] += 1
    elif address == block.REG_RING_STATUS and rdata & 1:
        cover["ring stopped"] += 1
    elif address == block.REG_RING_TAIL and regs[block.REG_RING_SIZE] and \
            (rdata - regs[block.REG_RING_HEAD]) & 0x1FFFF == regs[block.REG_RING_SIZE]:
        cover["ring full"] += 1
    elif block.COUNTERS.get(address) == "tag_drops" and rdata:
        cover["stale beats dropped and counted"] += 1


# points of the soft pool, from the context probes

CTX_FREE, CTX_LOADING, CTX_LOADED, CTX_RUNNING, CTX_SUSPENDED, CTX_UNLOADING = range(6)
CTX_NAMES = {0: "free", 1: "loading", 2: "loaded", 3: "running", 4: "suspended", 5: "unloading"}

# jobs suspended now, by (core, context), for the commits above
suspended = {}
# cycle of the last completion of each id
completed_at = {}


def context_state(core, ctx, state, job):
    if state == CTX_SUSPENDED:
        suspended[(core, ctx)] = job
    else:
        suspended.pop((core, ctx), None)


def drain(cover, contexts):
    """A soft core drained with its contexts as (state, job, host)."""
    states = [state for state, _, _ in contexts]
    if all(state == CTX_FREE for state in states):
        cover["drain of an idle soft core"] += 1
    for state in states:
        if state != CTX_FREE:
            cover[f"drain with a context {CTX_NAMES.get(state, state)}"] += 1
    if any(state == CTX_LOADED and host for state, _, host in contexts) and \
            any(state == CTX_RUNNING and not host for state, _, host in contexts):
        cover["drain with a loaded host context beside a running background context"] += 1


def job_z(bench, job_id):
    job = bench.model.jobs.get(job_id)
    profile = getattr(job, "profile", None)
    return getattr(profile, "z", None)


def context_samples(bench, states, last):
    """Context changes from sampled states {(core, ctx): (state, job, host)}; last holds the
    states and the Z of the last load of each core between calls."""
    for (core, ctx), (state, job, host) in sorted(states.items()):
        old_state, old_job = last.get((core, ctx), (CTX_FREE, None))
        last[(core, ctx)] = (state, job)
        context_state(core, ctx, state, job)
        if state == CTX_LOADING and (old_state != CTX_LOADING or job != old_job):
            z = job_z(bench, job)
            previous = last.get(("z", core))
            if z is not None and previous is not None and previous != z:
                bench.cover["soft core: Z change between back-to-back jobs"] += 1
            last[("z", core)] = z


class PoolWatch:
    """A listener of the soft-pool probes that names preemptions, cancelled loads, placements
    and Z changes on each core."""

    def __init__(self, bench, probes, z_of=None):
        self.bench = bench
        self.probes = probes
        self.z_of = z_of or (lambda job: job_z(bench, job))
        self.states = {}
        self.last_z = {}
        self.pending = []

    def __call__(self, kind, cycle, context):
        if kind == "iteration":
            self.settle(cycle)
            return
        self.settle(cycle)
        key = (context.core, context.ctx)
        old_state, old_job = self.states.get(key, (CTX_FREE, None))
        state, job, host = context.state, context.job, context.host
        self.states[key] = (state, job)
        context_state(context.core, context.ctx, state, job)
        cover = self.bench.cover
        if old_state in (CTX_LOADING, CTX_LOADED) and state == CTX_FREE and not host:
            cover["background load cancelled"] += 1
        new_load = state == CTX_LOADING and (old_state != CTX_LOADING or job != old_job)
        if new_load:
            self.load(context, job, host)
        if old_state == CTX_RUNNING and state == CTX_SUSPENDED:
            self.pending.append((cycle, context.core, context.ctx, job, context.loaded_at or 0))
            others = [c for c in self.probes.contexts[1 - context.core]] \
                if len(self.probes.contexts) == 2 else []
            if any(c.state == CTX_RUNNING and not c.host for c in others):
                cover["host preempts one of two background contexts"] += 1

    def load(self, context, job, host):
        cover = self.bench.cover
        z = self.z_of(job) if self.z_of else None
        if z is not None:
            last = self.last_z.get(context.core)
            if last is not None and last != z:
                cover["soft core: Z change between back-to-back jobs"] += 1
            self.last_z[context.core] = z
        if host and len(self.probes.contexts) == 2:
            mine = self.probes.contexts[context.core]
            other = self.probes.contexts[1 - context.core]
            idle = all(c.state == CTX_FREE for c in mine if c is not context)
            if idle and any(c.holding and not c.host for c in other):
                cover["host job placed on an idle soft core beside background work"] += 1

    def settle(self, cycle):
        """Name each suspension once the iteration pulses around it are in."""
        while self.pending and cycle - self.pending[0][0] > 4:
            when, core, ctx, job, loaded = self.pending.pop(0)
            model_job = self.bench.model.jobs.get(job)
            if model_job is None:
                continue
            done = sum(1 for pulse, c, x, j, _ in self.probes.iterations
                       if (c, x, j) == (core, ctx, job) and loaded <= pulse <= when + 3)
            if done >= model_job.sub["iter_budget"]:
                self.bench.cover["preemption at the start of the count pass"] += 1
            elif done:
                self.bench.cover["preemption at an iteration boundary"] += 1
