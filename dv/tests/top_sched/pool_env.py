import collections
import hashlib
import json
import os
import statistics
from pathlib import Path

import numpy as np
from cocotb.handle import ArrayObject, HierarchyArrayObject

from kyl_model import block, soft
from kyl_model.block import TABLE_SCHED

import codes
import kyl_cover
from bench import BenchError, Page
from sched_env import SCHED0, SchedBench, history_values

SOFT_CORES = 2
# the maps that the bench loads by default, which escalating pages are chosen with
DEFAULT_MAP = ([7, -7], [7, 5, 3, 1, -1, -3, -5, -7])
SOFT_CORE_BASE = 6
START_BOUND = 1000

CTX_FREE = 0
CTX_LOADING = 1
CTX_LOADED = 2
CTX_RUNNING = 3
CTX_SUSPENDED = 4
CTX_UNLOADING = 5
CTX_NAMES = {0: "free", 1: "loading", 2: "loaded", 3: "running", 4: "suspended", 5: "unloading"}
HOLDING = (CTX_LOADING, CTX_LOADED, CTX_RUNNING, CTX_SUSPENDED)
RUNNABLE = (CTX_LOADED, CTX_RUNNING, CTX_SUSPENDED)
# states in which the core shows a context whose load has ended
LOADED_STATES = (CTX_LOADED, CTX_RUNNING, CTX_SUSPENDED, CTX_UNLOADING)
# state changes of a context that a choice at a preemption point makes
SWITCH_STEPS = {(CTX_RUNNING, CTX_SUSPENDED), (CTX_SUSPENDED, CTX_RUNNING),
                (CTX_LOADED, CTX_RUNNING)}

# samples before an iteration pulse that show the contexts ahead of the switch, and after it by
# which the core shows what it runs next
BOUNDARY_BEFORE = 3
BOUNDARY_SETTLE = 4

# cycles a job may stay soft-eligible while a context already holds it, at a dispatch or a return
ELIGIBLE_OVERLAP = 3

# window around a background placement in which a waiting host job shows a broken host-first rule
HOST_FIRST_BEFORE = 16
HOST_FIRST_AFTER = 64

# cycles after a scheduling commit in which the scheduler may still use the table before it
SETTINGS_SETTLE = 4

# longest iteration of the production profile in the soft-core document, with margin
PRODUCTION_ITERATION = 760

# host schedule-cache fill with a fill of 2 + 256 words ahead of it on the bus
FILL_BOUND = 404

# cycles by which a job's since time may precede the rise of its soft_eligible bit
AGE_SLACK = 16

# samples before a host dispatch that must agree with the one of the dispatch, because the
# testbench does not see in which cycle the scheduler read a context that changed there
DISPATCH_SLACK = 2

JOB_BITS = (block.NUM_JOBS - 1).bit_length()


# pages

def busy_page(bench, profile, rate=0.2, die=None):
    """A page whose every sensing is the codeword with independent errors at a high rate, so no
    decoder converges on it."""
    return bench.new_page(profile, rber=rate, die=die)


def escalating_page(bench, hard_profile, soft_profile, rate, max_iterations, die=None,
                    tries=40):
    """A page whose first read the hard decoder fails and the one-sense soft decode corrects in at
    most max_iterations, both decided by the model."""
    llr_map = soft.LlrMap(*DEFAULT_MAP)
    for _ in range(tries):
        user = bench.nprng.integers(0, 256, hard_profile.user_bytes, dtype=np.uint8).tobytes()
        meta = bench.nprng.integers(0, 256, hard_profile.meta_bytes, dtype=np.uint8).tobytes()
        x = codes.encode(hard_profile, user, meta)
        y = codes.flip_at_rate(x, rate, bench.nprng)
        if bench.codec.decode(hard_profile, y).success:
            continue
        result = soft.decode_fixed(soft_profile, llr_map.map_one(y), max_iterations)
        if not result.success or not np.array_equal(result.x, x):
            continue
        key = (bench.next_page % 256 if die is None else die, bench.next_page)
        bench.next_page += 1
        bench.pages[key] = Page(hard_profile, x, user, meta, {(0, 0): y}, {"default": 0.0},
                                seed=bench.seed * 100003 + key[1])
        return key
    raise AssertionError(f"no escalating page at rate {rate} in {tries} tries")


def sweep_variant(profile, sweep_limit):
    """The same code with another hard sweep limit; the soft list and N are unchanged."""
    variant = profile.copy()
    variant.sweep_limit = sweep_limit
    variant.name = f"{profile.name}_s{sweep_limit}"
    return variant


# probes of the soft pool

def child(handle, name):
    found = getattr(handle, name, None)
    if found is None:
        raise BenchError(f"soft-pool probe {name} is missing under {handle._path}")
    return found


def soft_core_handle(dut, index):
    try:
        generate = dut.g_soft
        scope = generate[index] if isinstance(generate, HierarchyArrayObject) else \
            dut._id(f"g_soft[{index}]", extended=False)
        return scope.u_core
    except (AttributeError, KeyError, IndexError, TypeError) as exc:
        raise BenchError(f"soft core g_soft[{index}].u_core is not in the design: {exc!r}")


def read_lanes(handle, count):
    """Values of a port with one entry per context, packed or unpacked; None while any bit is
    unknown."""
    if isinstance(handle, ArrayObject):
        values = []
        for index in range(count):
            value = handle[index].value
            if not value.is_resolvable:
                return None
            values.append(int(value) if len(value) == 1 else value.to_unsigned())
        return values
    value = handle.value
    if not value.is_resolvable:
        return None
    width = len(value) // count
    word = value.to_unsigned() if len(value) > 1 else int(value)
    return [(word >> (width * index)) & ((1 << width) - 1) for index in range(count)]


def read_bit(handle):
    value = handle.value
    return int(value) if value.is_resolvable else 0


class Reservations:
    """Soft contexts taken by a dispatch that the core does not show yet. The soft-pool document
    (section Contexts) counts a context as taken from the cycle after its dispatch until it is
    free again, through the scheduler's record and the generator's pending, and pending falls in
    the cycle after the return handshake of a cancelled load or dropped launch. A reservation
    therefore ends once the core shows the job loaded, or one cycle after the generator hands the
    job back."""

    def __init__(self):
        self.held = {}
        self.arriving = []
        self.leaving = []

    def step(self, cycle, dispatches, returns):
        """Open a cycle: apply the dispatches and returns of the cycle before, and keep this
        cycle's, (core, ctx, job) and jobs, for the next."""
        for job in self.leaving:
            for key in [key for key, (held, _) in self.held.items() if held == job]:
                del self.held[key]
        for core, ctx, job in self.arriving:
            self.held[core, ctx] = (job, cycle - 1)
        self.arriving = list(dispatches)
        self.leaving = list(returns)

    def shown(self, core, ctx, state, job):
        """Release the reservation of a context that shows its job loaded, and return the
        context that a dispatch of a job now loaded elsewhere named, if any."""
        if state not in LOADED_STATES:
            return None
        held = self.held.get((core, ctx))
        if held is not None and held[0] == job:
            del self.held[core, ctx]
            return None
        if state != CTX_LOADED:
            return None
        return next((key for key, (other, _) in self.held.items() if other == job), None)

    def by_core(self):
        """(job, dispatch cycle) of the reservations of each core."""
        found = [[] for _ in range(SOFT_CORES)]
        for (core, _), held in sorted(self.held.items()):
            found[core].append(held)
        return found


def core_taken(sample, core, job, before):
    """Whether a core has a context taken in a (contexts, reserved) sample, counting only the
    reservations of other jobs dispatched before a cycle."""
    contexts, reserved = sample
    return any(state != CTX_FREE for state, _, _ in contexts[core]) or \
        any(held != job and dispatched < before for held, dispatched in reserved[core])


def passed_over(window, mine, other, job, before):
    """Whether a host job placed on core mine passed over an idle core other: no sample of the
    window shows a context of other taken and every sample shows one of mine taken."""
    return not any(core_taken(sample, other, job, before) for sample in window) and \
        all(core_taken(sample, mine, job, before) for sample in window)


def ports_only(window):
    """The window without its reservations, as the context ports alone show it."""
    return [(contexts, [[] for _ in range(SOFT_CORES)]) for contexts, _ in window]


class Context:
    def __init__(self, core, ctx):
        self.core = core
        self.ctx = ctx
        self.state = CTX_FREE
        self.job = 0
        self.host = 0
        self.since = 0
        self.iterations = 0
        self.loaded_at = None
        self.iteration_cycles = []
        self.log = [(0, CTX_FREE, 0, 0)]

    def at(self, cycle):
        """(state, job, host) in force at a cycle."""
        for when, state, job, host in reversed(self.log):
            if when <= cycle:
                return state, job, host
        return CTX_FREE, 0, 0

    @property
    def holding(self):
        return self.state != CTX_FREE

    def __repr__(self):
        return (f"core {self.core} ctx {self.ctx} {CTX_NAMES.get(self.state, self.state)} job "
                f"{self.job}{' host' if self.host else ''}")


class Credit:
    """The credits and protected cores of the soft-pool document, computed from the probes as
    intervals [low, high] wherever the testbench cannot tell the order of two events. The
    protected cores are followed twice, once with the pool credit's low end and once with its
    high end, and are known where the two agree."""

    def __init__(self, probes):
        self.probes = probes
        self.low = self.high = 0
        self.history = [(0, 0, 0)]
        self.clamped = 0
        self.protected_low = set()
        self.protected_high = set()
        self.protection_log = [(0, frozenset(), frozenset())]
        self.core_low = [0] * SOFT_CORES
        self.core_high = [0] * SOFT_CORES
        self.core_history = [[(0, 0, 0)] for _ in range(SOFT_CORES)]
        self.settings = [(0, 64, frozenset(range(SOFT_CORES)))]

    def share(self):
        table = self.probes.bench.model.tables[TABLE_SCHED]
        fields = SCHED0.unpack(table.words[table.current][0])
        return fields["soft_share"], fields["credit_window"]

    def protectable(self):
        """Protectable soft cores: enabled, and allowed a background class by the class masks of
        the current scheduling table. A core drains only while its CORE_ENABLE bit is clear, so
        the bit stands for both conditions."""
        model = self.probes.bench.model
        table = model.tables[TABLE_SCHED]
        return frozenset(block.protectable_cores(table.words[table.current][1],
                                                 model.regs[block.REG_CORE_ENABLE]))

    def cores(self):
        """Q, which P and t follow."""
        return len(self.protectable())

    @property
    def protected_cores(self):
        """Cores surely protected now."""
        return self.protected_low & self.protected_high

    @property
    def protected(self):
        """(core, ctx, job) of the lowest surely protected core, or None."""
        cores = sorted(self.protected_cores)
        if not cores:
            return None
        context = self.probes.background_of(cores[0])
        return (cores[0], context.ctx if context else None, context.job if context else None)

    def is_protected(self, core, ctx=None):
        if core not in self.protected_cores:
            return False
        context = self.probes.background_of(core)
        return ctx is None or (context is not None and context.ctx == ctx)

    def iteration(self, cycle, host):
        share, window = self.share()
        always, ever = self.probes.background_waiting(cycle - 4, cycle) if host else (1, 1)
        low = block.pool_step(self.low, share, window, host, always)
        high = block.pool_step(self.high, share, window, host, ever)
        if host:
            unclamped = (self.low + (share if always else 0), self.high + (share if ever else 0))
        else:
            unclamped = (self.low - 256 + share, self.high - 256 + share)
        if (low, high) != unclamped:
            self.clamped += 1
        self.low, self.high = low, high
        self.history.append((cycle, self.low, self.high))

    def core_iteration(self, cycle, core, host):
        """Core credit of the core that completed an iteration; a host iteration counts only
        while the core holds a runnable background context, known or not at the pulse. A pulse
        near a scheduling commit is stepped with the settings before and after it."""
        if host:
            counts = self.probes.background_runnable_near(core, cycle)
            options = [True, False] if counts is None else [counts]
        else:
            options = [True]
        values = []
        for share, cores in self.settings_near(cycle):
            for credit in (self.core_low[core], self.core_high[core]):
                values += [block.core_step(credit, share, host, cores) if count else credit
                           for count in options]
        self.core_low[core], self.core_high[core] = min(values), max(values)
        self.core_history[core].append((cycle, self.core_low[core], self.core_high[core]))

    def next_core_credit(self, core, host):
        """D', the core credit after the step of a pass of the given kind, as an interval."""
        values = [block.core_step(credit, share, host, cores)
                  for share, cores in self.settings_near(self.probes.bench.cycle)
                  for credit in (self.core_low[core], self.core_high[core])]
        return min(values), max(values)

    def settings_near(self, cycle):
        """(share, background cores) of every scheduling table in force within SETTLE cycles
        before a cycle, because the scheduler takes a commit a cycle or two after the model."""
        found = {(self.settings[-1][1], len(self.settings[-1][2]))}
        for when, share, protectable in reversed(self.settings):
            found.add((share, len(protectable)))
            if when < cycle - SETTINGS_SETTLE:
                break
        return found

    def update_protection(self, cycle):
        share, _ = self.share()
        protectable = self.protectable()
        cores = len(protectable)
        if (share, protectable) != self.settings[-1][1:]:
            self.settings.append((cycle, share, protectable))
        candidates = {core for core in protectable
                      if self.probes.background_of(core, runnable=True) is not None}
        low = block.protection(self.protected_low, candidates, share, self.low, cores)
        high = block.protection(self.protected_high, candidates, share, self.high, cores)
        if (low, high) != (self.protected_low, self.protected_high):
            self.protected_low, self.protected_high = low, high
            self.protection_log.append((cycle, frozenset(low), frozenset(high)))

    def at(self, cycle):
        index = len(self.history) - 1
        while index > 0 and self.history[index][0] > cycle:
            index -= 1
        return self.history[index][1:]

    def surely_positive(self, low_cycle, high_cycle):
        return all(self.at(c)[0] > 0 for c in self.changes(low_cycle, high_cycle))

    def surely_not_positive(self, low_cycle, high_cycle):
        return all(self.at(c)[1] <= 0 for c in self.changes(low_cycle, high_cycle))

    def changes(self, low_cycle, high_cycle):
        return [low_cycle] + [c for c, _, _ in self.history if low_cycle < c <= high_cycle]


class KeptLoads:
    """The job marks of Kyllini-LDPC LLR generator, section Cancels and returns, from the ports
    of the soft pool, and the rule that a background load whose launch found its job marked is
    cancelled only by a cancel request of the scheduler, never for a host launch.

    A mark is set when a background load of the job ends cancelled and cleared when a load of it
    finishes, which the core shows as its context leaving loading with the job. A host launch
    cancels only a streaming load, and only a cancel request drops a queued launch, so the return
    of a background job whose context got no cancel request since its dispatch ends a load of it
    cancelled. With a cancel request the mark is known set only when the context showed the load,
    or the mark was set before. A launch takes the mark of its job on arrival, after the dispatch,
    and no other load of the job can end in between, so the mark at the dispatch is the one the
    launch takes."""

    def __init__(self, probes):
        self.probes = probes
        self.reset()

    def reset(self):
        # True where set, None where unknown; a mark outlives its job
        self.marks = {}
        self.dispatched = {}
        self.requested = {}
        self.shown = set()
        self.outcomes = collections.Counter()
        self.log = []

    def sample(self, cycle, dispatches, returns, request):
        if request is not None:
            self.requested[request] = cycle
        for job in returns:
            self.returned(cycle, job)
        for core, ctx, job in dispatches:
            self.forget(job)
            self.dispatched[core, ctx] = (job, cycle, self.marks.get(job, False))
            self.shown.discard((core, ctx))

    def loading(self, core, ctx):
        self.shown.add((core, ctx))

    def finished(self, job):
        self.marks[job] = False
        self.forget(job)
        self.outcomes["finished"] += 1

    def forget(self, job):
        for key in [key for key, (held, _, _) in self.dispatched.items() if held == job]:
            del self.dispatched[key]

    def loading_job(self, job):
        """True while the context of the job's last dispatch shows a load."""
        for (core, ctx), (held, _, _) in self.dispatched.items():
            if held == job and self.probes.contexts[core][ctx].state == CTX_LOADING:
                return True
        return False

    def returned(self, cycle, job):
        place = next((key for key, (held, _, _) in self.dispatched.items() if held == job), None)
        if place is None:
            return
        _, dispatched, mark = self.dispatched.pop(place)
        if not self.probes.background_mask >> job & 1:
            return
        requested = self.requested.get(place, -1) >= dispatched
        self.log.append((cycle, job, place, dispatched, mark, requested))
        if requested:
            self.outcomes["cancel request"] += 1
            self.marks[job] = True if mark or place in self.shown else None
            return
        if mark:
            self.outcomes["kept load cancelled"] += 1
            self.probes.violation("kept", f"background job {job}, dispatched to soft core "
                                          f"{place[0]} ctx {place[1]} at cycle {dispatched} with "
                                          f"its mark set, was handed back at cycle {cycle} with "
                                          f"no cancel request for that context")
        elif mark is None:
            self.outcomes["undecided"] += 1
        else:
            self.outcomes["cancelled for a host launch"] += 1
        self.marks[job] = True

    def summary(self):
        return ", ".join(f"{name} {count}" for name, count in sorted(self.outcomes.items()))


class SoftProbes:
    """Samples soft_eligible and the context ports of both soft cores every cycle, measures
    starts, counts iterations per context and checks the context rules of the soft pool."""

    def __init__(self, bench):
        self.bench = bench
        dut = bench.dut
        self.eligible_handle = child(dut, "soft_eligible")
        self.handles = []
        for index in range(SOFT_CORES):
            core = soft_core_handle(dut, index)
            self.handles.append({name: child(core, name) for name in
                                 ("ctx_state", "ctx_job", "ctx_host", "iteration_done",
                                  "iteration_host")})
        self.dispatch_handles = {name: child(dut, f"soft_dispatch_{name}")
                                 for name in ("valid", "job", "core", "ctx")}
        self.return_handles = {name: child(dut, name) for name in
                               ("llr_return_valid", "llr_return_ready", "llr_return")}
        self.core_handles = [child(dut, name) for name in ("core_enabled", "core_draining")]
        self.cancel_handles = {name: child(dut, f"cancel_req_{name}")
                               for name in ("valid", "core", "ctx")}
        self.open_log = collections.deque(maxlen=400)
        self.placements = collections.Counter()
        self.reservations = Reservations()
        self.reserved_log = collections.deque(maxlen=400)
        self.reserved_placements = []
        self.host_dispatches = {}
        self.placement_notes = set()
        self.contexts = [[Context(core, ctx) for ctx in range(2)] for core in range(SOFT_CORES)]
        self.eligible = 0
        self.background_mask = 0
        self.rise = {}
        self.fall = {}
        self.starts = []
        self.transitions = []
        self.iterations = []
        self.cancelled_loads = []
        self.snapshots = collections.deque(maxlen=400)
        self.eligible_log = collections.deque(maxlen=8)
        self.suspended_on = {}
        self.overlap = collections.Counter()
        self.holding_out = [None] * SOFT_CORES
        self.iteration_limit = PRODUCTION_ITERATION
        self.credit = Credit(self)
        self.listeners = []
        self.unknown_reported = False
        self.violations = collections.Counter()
        self.loads_seen = 0
        self.suspensions = 0
        self.dispatched = {}
        self.returns = []
        self.background_rises = None
        self.last_iteration = [None] * SOFT_CORES
        self.lengths = []
        self.edges = {}
        self.host_first_checks = collections.deque()
        self.boundaries = collections.deque()
        self.choices = collections.Counter()
        self.choice_log = []
        self.idle_since = [None] * SOFT_CORES
        self.cycle_hooks = []
        self.kept = KeptLoads(self)

    def admitted(self, sub, kind, job):
        bit = 1 << sub["job"]
        if kind == "admitted" and sub["job_class"] != block.CLASS_HOST:
            self.background_mask |= bit
        elif kind != "dup":
            self.background_mask &= ~bit

    def violation(self, kind, message):
        self.violations[kind] += 1
        if self.violations[kind] <= 3:
            self.bench.error(f"{kind}: {message}")

    # sampling
    def read_eligible(self):
        handle = self.eligible_handle
        if isinstance(handle, ArrayObject):
            vector = 0
            for job in range(block.NUM_JOBS):
                if read_bit(handle[job]):
                    vector |= 1 << job
            return vector
        value = handle.value
        if not value.is_resolvable:
            return None
        return value.to_unsigned()

    def read_dispatches(self):
        handles = self.dispatch_handles
        if not read_bit(handles["valid"]):
            return []
        job = handles["job"].value
        if not job.is_resolvable:
            self.bench.error("soft_dispatch_job holds unknown bits in a dispatch")
            return []
        return [(read_bit(handles["core"]), read_bit(handles["ctx"]), job.to_unsigned())]

    def read_returns(self):
        handles = self.return_handles
        if not (read_bit(handles["llr_return_valid"]) and read_bit(handles["llr_return_ready"])):
            return []
        value = handles["llr_return"].value
        if not value.is_resolvable:
            self.bench.error("llr_return holds unknown bits in a return")
            return []
        return [value.to_unsigned() >> (len(value) - JOB_BITS)]

    def read_cancel_request(self):
        """(core, ctx) of the scheduler's cancel request to the LLR generator, or None."""
        handles = self.cancel_handles
        if not read_bit(handles["valid"]):
            return None
        return read_bit(handles["core"]), read_bit(handles["ctx"])

    def read_open(self):
        """Bits of the soft cores that are enabled and not draining, as the scheduler's inputs
        show them."""
        enabled, draining = (read_lanes(handle, 1) for handle in self.core_handles)
        if enabled is None or draining is None:
            return 0
        return (enabled[0] & ~draining[0]) >> SOFT_CORE_BASE & ((1 << SOFT_CORES) - 1)

    def sample(self, cycle):
        self.open_log.append((cycle, self.read_open()))
        dispatches = self.read_dispatches()
        returns = self.read_returns()
        self.reservations.step(cycle, dispatches, returns)
        self.kept.sample(cycle, dispatches, returns, self.read_cancel_request())
        vector = self.read_eligible()
        if vector is None:
            if not self.unknown_reported:
                self.bench.error("soft_eligible holds unknown bits out of reset")
                self.unknown_reported = True
            vector = self.eligible
        rises = vector & ~self.eligible
        falls = self.eligible & ~vector
        if rises & self.background_mask and self.background_rises is not None:
            for job in bits_of(rises & self.background_mask):
                ahead = bin(self.eligible & self.background_mask).count("1")
                self.background_rises.setdefault(job, []).append((cycle, ahead))
        for job in bits_of(rises):
            self.rise[job] = cycle
            if self.dispatched.pop(job, None) is not None:
                self.returns.append((cycle, job))
        for job in bits_of(falls):
            self.fall[job] = cycle
            self.dispatched[job] = cycle
            if self.background_mask >> job & 1:
                self.host_first_checks.append((cycle, job))
        for job in bits_of(rises | falls):
            self.edges.setdefault(job, []).append((cycle, vector >> job & 1))
        self.eligible = vector
        self.eligible_log.append((cycle, vector))

        for core, handles in enumerate(self.handles):
            states = read_lanes(handles["ctx_state"], 2)
            jobs = read_lanes(handles["ctx_job"], 2)
            if states is None or jobs is None:
                if not self.unknown_reported:
                    self.bench.error(f"soft core {core}: ctx_state or ctx_job unknown out of reset")
                    self.unknown_reported = True
                continue
            hosts = None
            for ctx, context in enumerate(self.contexts[core]):
                if states[ctx] != context.state or (states[ctx] != CTX_FREE and
                                                    jobs[ctx] != context.job):
                    hosts = hosts or read_lanes(handles["ctx_host"], 2) or [0, 0]
                    self.transition(cycle, context, states[ctx], jobs[ctx], hosts[ctx])
            for ctx, context in enumerate(self.contexts[core]):
                named = self.reservations.shown(core, ctx, context.state, context.job)
                if named is not None:
                    self.violation("placement", f"job {context.job} dispatched to core "
                                                f"{named[0]} ctx {named[1]} shows in {context}")
            if read_bit(handles["iteration_done"]):
                self.iteration_done(cycle, core, read_bit(handles["iteration_host"]))
        self.credit.update_protection(cycle)
        self.check(cycle)
        while self.boundaries and self.boundaries[0]["cycle"] + BOUNDARY_SETTLE <= cycle:
            self.judge_boundary(self.boundaries.popleft())
        for hook in self.cycle_hooks:
            hook(cycle)
        self.snapshots.append((cycle, [[(c.state, c.job, c.host) for c in core]
                                       for core in self.contexts]))
        self.reserved_log.append((cycle, self.reservations.by_core()))
        for core, ctx, job in dispatches:
            self.check_open(cycle, core, job)
            if not self.background_mask >> job & 1:
                self.host_dispatches[job] = (cycle, core)
                self.check_dispatch(cycle, core, job)

    def transition(self, cycle, context, state, job, host):
        old, old_job = context.state, context.job
        self.transitions.append((cycle, context.core, context.ctx, old, state, job, host))
        if old in (CTX_LOADING, CTX_LOADED) and state == CTX_FREE and not context.host:
            self.cancelled_loads.append((cycle, context.core, context.ctx, old_job))
        if old == CTX_SUSPENDED and (state != CTX_SUSPENDED or job != old_job):
            self.suspended_on.pop(old_job, None)
        new_load = state in (CTX_LOADING, CTX_LOADED) and (old in (CTX_FREE, CTX_UNLOADING)
                                                          or job != old_job)
        if new_load:
            self.loads_seen += 1
            context.iterations = 0
            context.iteration_cycles = []
            context.loaded_at = cycle
            where = self.suspended_on.get(job)
            if where is not None and where != (context.core, context.ctx):
                self.violation("R5", f"job {job} loads into core {context.core} ctx "
                                     f"{context.ctx} while it is suspended on core {where[0]} "
                                     f"ctx {where[1]}")
        if state == CTX_LOADING:
            self.kept.loading(context.core, context.ctx)
        elif old == CTX_LOADING and state in LOADED_STATES:
            self.kept.finished(job)
        if state == CTX_LOADED and old == CTX_LOADING:
            # ctx_job and ctx_host name the new load from here on
            self.check_placement(context.loaded_at or cycle, context, job, host)
        if state == CTX_SUSPENDED and old != CTX_SUSPENDED:
            self.suspensions += 1
            self.suspended_on[job] = (context.core, context.ctx)
        if state == CTX_RUNNING:
            self.dispatched.pop(job, None)
        if state == CTX_RUNNING and old != CTX_RUNNING and old != CTX_SUSPENDED:
            rise = self.rise.pop(job, None)
            if rise is not None:
                self.starts.append(dict(job=job, host=host, rise=rise, start=cycle,
                                        core=context.core, ctx=context.ctx))
        context.state, context.job, context.host = state, job, host
        context.since = cycle
        context.log.append((cycle, state, job, host))
        for listener in list(self.listeners):
            listener("state", cycle, context)

    def iteration_done(self, cycle, core, host):
        chosen = None
        for snap_cycle, snap in self.snapshots:
            if not 1 <= cycle - snap_cycle <= 3:
                continue
            for ctx in range(2):
                state, _, ctx_host = snap[core][ctx]
                if state == CTX_RUNNING and ctx_host == host:
                    chosen = ctx
            if chosen is not None and cycle - snap_cycle <= 2:
                break
        if chosen is None:
            self.violation("iteration", f"iteration_done on soft core {core} with no "
                                        f"{'host' if host else 'background'} context running "
                                        f"in the cycles before it")
            self.credit.iteration(cycle, host)
            return
        context = self.contexts[core][chosen]
        last = self.last_iteration[core]
        if last is not None and last[1:] == (chosen, context.job):
            self.lengths.append(cycle - last[0])
        self.last_iteration[core] = (cycle, chosen, context.job)
        context.iterations += 1
        context.iteration_cycles.append(cycle)
        self.iterations.append((cycle, core, chosen, context.job, host))
        self.boundary(cycle, core, context)
        self.credit.iteration(cycle, host)
        self.credit.core_iteration(cycle, core, host)
        for listener in list(self.listeners):
            listener("iteration", cycle, context)

    # choice at each preemption point
    def background_of(self, core, runnable=False):
        """The background context of a soft core, holding or only runnable, or None."""
        states = RUNNABLE if runnable else HOLDING
        return next((c for c in self.contexts[core] if not c.host and c.state in states), None)

    def holds_both(self, core):
        kinds = {c.host for c in self.contexts[core] if c.state in RUNNABLE}
        return kinds == {0, 1}

    def background_runnable_near(self, core, cycle):
        """Whether the core held a runnable background context around a cycle, None when that
        changed within two cycles of it."""
        values = set()
        for snap_cycle, snap in self.snapshots:
            if abs(snap_cycle - cycle) <= 2:
                values.add(any(state in RUNNABLE and not host for state, _, host in snap[core]))
        values.add(self.background_of(core, runnable=True) is not None)
        return values.pop() if len(values) == 1 else None

    def boundary(self, cycle, core, context):
        """Note the preemption point that ends this iteration, to be judged against the model
        once the core has shown what it runs next."""
        before = next((snap for c, snap in self.snapshots if c == cycle - BOUNDARY_BEFORE), None)
        if before is None:
            return
        share, _ = self.credit.share()
        pools = [self.credit.at(cycle - BOUNDARY_BEFORE - 3), (self.credit.low, self.credit.high)]
        # a host job placed in a free context counts as host work the core waits for
        reserved = next((held for c, held in self.reserved_log if c == cycle - BOUNDARY_BEFORE),
                        [[] for _ in range(SOFT_CORES)])
        placed = any(not self.background_mask >> job & 1 for job, _ in reserved[core])
        self.boundaries.append(dict(
            cycle=cycle, core=core, ctx=context.ctx, job=context.job, host=context.host,
            before=before[core], share=share, placed_host=placed,
            pool=(min(p[0] for p in pools), max(p[1] for p in pools)),
            next_credit=self.credit.next_core_credit(core, bool(context.host)),
            protected=self.protection_near(core, cycle)))

    def protection_near(self, core, cycle):
        """Whether the core was protected around the choice, None when that is not known or
        changed there."""
        values = set()
        for when, low, high in self.credit.protection_log:
            if when > cycle + BOUNDARY_SETTLE:
                break
            value = (core in low) if (core in low) == (core in high) else None
            if when <= cycle - BOUNDARY_BEFORE - 2:
                values = {value}
            else:
                values.add(value)
        if len(values) != 1:
            return None
        return values.pop()

    def judge_boundary(self, point):
        core, cycle = point["core"], point["cycle"]
        after = next((snap for c, snap in self.snapshots if c == cycle + BOUNDARY_SETTLE - 1),
                     None)
        if after is None:
            return self.tally(point, "undecided", "no sample after the boundary")
        before, now = point["before"], after[core]
        ran = before[point["ctx"]]
        if now[point["ctx"]][0] not in HOLDING or now[point["ctx"]][1] != ran[1]:
            return self.tally(point, "ended", "the decode ended or was handed back")
        for ctx in range(2):
            if before[ctx][0] != now[ctx][0] and \
                    (before[ctx][0], now[ctx][0]) not in SWITCH_STEPS:
                return self.tally(point, "undecided", f"context {ctx} went from "
                                  f"{CTX_NAMES[before[ctx][0]]} to {CTX_NAMES[now[ctx][0]]}")
        host_ready = any(state in HOLDING and host for state, _, host in before) or \
            point.get("placed_host", False)
        background_ready = any(state in RUNNABLE and not host for state, _, host in before)
        running = [host for state, _, host in now if state == CTX_RUNNING]
        if running:
            seen = "host" if running[0] else "background"
        elif any(state in (CTX_LOADING, CTX_LOADED, CTX_SUSPENDED) and host
                 for state, _, host in now) or \
                any(state == CTX_SUSPENDED and not host for state, _, host in now):
            seen = "host"
        else:
            seen = None
        protected = point["protected"]
        pool = sign_of(point["pool"])
        credit = sign_of(point["next_credit"])
        both = host_ready and background_ready
        if both and protected is None:
            return self.tally(point, "undecided", "the protection is not known at the boundary")
        if both and protected and pool is None:
            return self.tally(point, "undecided", "the pool credit's sign is not known")
        if both and protected and pool and credit is None:
            return self.tally(point, "undecided", "the core credit's sign is not known")
        choice = block.choose(host_ready, background_ready, bool(protected),
                              1 if pool else 0, 1 if credit else 0)
        if choice.run is None:
            return self.tally(point, "undecided", "nothing runnable")
        kind = "single" if not both else "alternating" if protected and pool else "yield"
        if seen == choice.run:
            return self.tally(point, kind, choice.rule)
        self.violation("boundary", f"soft core {core} at the preemption point of cycle {cycle} "
                                   f"ran {seen}, the model chose {choice.run} ({choice.rule}); "
                                   f"pool credit {point['pool']}, next core credit "
                                   f"{point['next_credit']}, protected {protected}, share "
                                   f"{point['share']}, contexts before {before}, after {now}")
        self.tally(point, "mismatch", choice.rule)

    def tally(self, point, outcome, rule):
        self.choices[outcome] += 1
        self.choice_log.append((point["cycle"], point["core"], outcome, rule))

    def choice_summary(self):
        return ", ".join(f"{name} {count}" for name, count in sorted(self.choices.items()))

    def check_idle(self, cycle):
        """A core that runs nothing beside a loaded or suspended host context for longer than a
        host fill idles beside ready host work."""
        for core in range(SOFT_CORES):
            states = self.contexts[core]
            ready = any(c.host and c.state in (CTX_LOADED, CTX_SUSPENDED) for c in states)
            if ready and not any(c.state == CTX_RUNNING for c in states):
                if self.idle_since[core] is None:
                    self.idle_since[core] = cycle
                elif cycle - self.idle_since[core] == FILL_BOUND + 64:
                    self.violation("P3", f"soft core {core} runs nothing beside a ready host "
                                         f"context since cycle {self.idle_since[core]}: "
                                         f"{states}")
            else:
                self.idle_since[core] = None

    # rules
    def background_waiting(self, low, high):
        entries = [vector for cycle, vector in self.eligible_log if low <= cycle <= high]
        if not entries:
            entries = [self.eligible]
        waiting = [bool(vector & self.background_mask) for vector in entries]
        return all(waiting), any(waiting)

    def holding(self):
        return [c for core in self.contexts for c in core if c.state in HOLDING]

    def check(self, cycle):
        seen = {}
        for context in self.holding():
            if context.state == CTX_LOADING:
                # ctx_job may still name the previous load of the context
                continue
            other = seen.get(context.job)
            if other is not None:
                self.violation("R5", f"job {context.job} held by {other} and {context} at once")
            seen[context.job] = context
            self.check_overlap(context.job, context)
        for (core, ctx), (job, _) in self.reservations.held.items():
            if job not in seen:
                self.check_overlap(job, f"its dispatch to core {core} ctx {ctx} is outstanding")
        for core in range(SOFT_CORES):
            background = [c for c in self.contexts[core] if c.holding and not c.host]
            if len(background) > 1:
                self.violation("placement", f"soft core {core} holds two background contexts: "
                                            f"{background}")
        self.check_holding_out(cycle)
        self.check_idle(cycle)
        while self.host_first_checks and self.host_first_checks[0][0] + HOST_FIRST_AFTER < cycle:
            self.check_host_first(*self.host_first_checks.popleft())

    def check_overlap(self, job, where):
        if self.eligible >> job & 1:
            self.overlap[job] += 1
            if self.overlap[job] == ELIGIBLE_OVERLAP + 1:
                self.violation("R5", f"job {job} is soft-eligible while {where}")
        else:
            self.overlap[job] = 0

    def check_holding_out(self, cycle):
        """A background context that runs beside a loaded host context past one iteration and
        a fill has not yielded at its preemption point. Only a protected core may do so, and only
        while the credit is positive."""
        limit = self.iteration_limit + FILL_BOUND + 64
        late = []
        for core in range(SOFT_CORES):
            states = self.contexts[core]
            runs = any(c.state == CTX_RUNNING and not c.host for c in states)
            waits = any(c.state == CTX_LOADED and c.host for c in states)
            if runs and waits:
                if self.holding_out[core] is None:
                    self.holding_out[core] = cycle
                if cycle - self.holding_out[core] > limit:
                    late.append(core)
            else:
                self.holding_out[core] = None
        share, _ = self.credit.share()
        if len(late) > block.protected_limit(share, self.credit.cores()):
            self.violation("R1", f"both soft cores keep a background job running beside a loaded "
                                 f"host job for over {limit} cycles at a share of {share}")
        for core in late:
            since = self.holding_out[core]
            if self.credit.surely_not_positive(since, cycle):
                self.violation("R1", f"soft core {core} keeps a background job running beside a "
                                     f"loaded host job since cycle {since} with the credit never "
                                     f"positive")

    def eligible_throughout(self, job, low, high):
        level = 0
        for when, value in self.edges.get(job, []):
            if when <= low:
                level = value
            elif when <= high and not value:
                return False
        return bool(level)

    def check_host_first(self, cycle, background):
        """While the credit is not positive a host winner takes a free context first, so no
        background job is placed while a host job waits before and after it, unless the
        background job's key may have reached the age limit."""
        if not self.soft_masks_allow_host() or self.may_be_aged(background, cycle):
            return
        low, high = cycle - HOST_FIRST_BEFORE, cycle + HOST_FIRST_AFTER
        if not self.credit.surely_not_positive(low, cycle):
            return
        for job in self.edges:
            if self.background_mask >> job & 1:
                continue
            if self.eligible_throughout(job, low, high):
                self.violation("S2", f"background job {background} placed at cycle {cycle} with "
                                     f"the credit not positive while host job {job} was eligible "
                                     f"from before cycle {low} to after {high}")
                return

    def may_be_aged(self, job, cycle):
        """Whether the key of a background job placed in a cycle may have reached the age limit,
        counting its age from the last rise of its soft_eligible bit less AGE_SLACK cycles."""
        rises = [when for when, level in self.edges.get(job, []) if level and when <= cycle]
        entry = self.bench.model.jobs.get(job)
        if not rises or entry is None:
            return True
        table = self.bench.model.tables[TABLE_SCHED]
        fields = SCHED0.unpack(table.words[table.current][0])
        term = fields[f"weight{entry.sub['job_class']}"] << fields["aging_shift"]
        return block.aged(term, cycle - rises[-1] + AGE_SLACK)

    def core_takes_host(self, core, low, high):
        """True when the class masks allowed host work on a soft core all through [low, high]."""
        masks = history_values(self.bench.mask_history, low, high)
        return all(mask[SOFT_CORE_BASE + core] & 1 for mask in masks)

    def open_throughout(self, core, low, high):
        """True when a soft core was enabled and not draining in every sample of [low, high]."""
        found = [bits >> core & 1 for cycle, bits in self.open_log if low <= cycle <= high]
        return bool(found) and all(found)

    def check_open(self, cycle, core, job):
        """A core that is disabled or draining takes no job (section Placement). The scheduler
        may place from inputs up to SETTINGS_SETTLE cycles old."""
        if not any(bits >> core & 1 for when, bits in self.open_log
                   if cycle - SETTINGS_SETTLE <= when <= cycle):
            self.violation("placement", f"job {job} dispatched to soft core {core}, which was "
                                        f"disabled or draining since cycle "
                                        f"{cycle - SETTINGS_SETTLE}")

    def soft_masks_allow_host(self):
        table = self.bench.model.tables[TABLE_SCHED]
        word1 = table.words[table.current][1]
        return all(word1 >> (4 * (SOFT_CORE_BASE + core)) & 1 for core in range(SOFT_CORES))

    def samples(self, low, high):
        """(contexts, reserved) of every kept cycle in [low, high)."""
        return [(snap, reserved) for (c, snap), (_, reserved)
                in zip(self.snapshots, self.reserved_log) if low <= c < high]

    def judge_placement(self, window, mine, job, dispatched, low, high, when):
        """Fail a host placement that passed over an idle core, and note one that only the
        reservations made right, once for each dispatch."""
        for other in range(SOFT_CORES):
            if other == mine or not self.core_takes_host(other, low, high):
                continue
            if not self.open_throughout(other, low - SETTINGS_SETTLE, high):
                self.placements["other core closed"] += 1
                continue
            self.placements["judged"] += 1
            if passed_over(window, mine, other, job, dispatched):
                kind = "S3"
            elif passed_over(ports_only(window), mine, other, job, dispatched):
                kind = "reserved"
            else:
                continue
            if (kind, job, dispatched) in self.placement_notes:
                continue
            self.placement_notes.add((kind, job, dispatched))
            if kind == "S3":
                self.violation("S3", f"host job {job} placed on soft core {mine}, which holds "
                                     f"work, while soft core {other} was idle {when}")
            else:
                reserved = sorted({held for _, jobs in window for held, _ in jobs[other]})
                self.reserved_placements.append((high, job, mine, other, reserved))
                self.bench.log.info("host job %d placed on soft core %d while soft core %d "
                                    "showed no context but was taken by the dispatch of job %s",
                                    job, mine, other, reserved)

    def check_dispatch(self, cycle, core, job):
        """A host job goes to an idle core before a core that holds work, judged at its
        dispatch. A core is idle while none of its contexts is taken, counting the contexts of
        dispatches that it does not show yet (soft-pool document, section Contexts)."""
        low = cycle - DISPATCH_SLACK
        window = self.samples(low, cycle + 1)
        if len(window) != DISPATCH_SLACK + 1:
            return
        self.judge_placement(window, core, job, cycle, low, cycle, "at its dispatch")

    def check_placement(self, cycle, context, job, host):
        """The same rule from the fall of the job's soft_eligible bit to its load, so a core
        that stays idle until then is caught even where the dispatch was not seen. Only the
        reservations of dispatches made before the job's own count, because a later dispatch
        cannot have made the placement right."""
        if not host:
            return
        since = self.fall.get(job, cycle)
        dispatched, _ = self.host_dispatches.get(job, (since, None))
        window = self.samples(since, cycle)
        if not window or cycle - since > len(self.snapshots):
            return
        self.judge_placement(window, context.core, job, dispatched, since, cycle,
                             "until its load")

    def dump(self, name):
        """Write the probe record of a test beside its results, for a look after the run."""
        folder = os.environ.get("KYL_TEST_DIR")
        if not folder:
            return
        record = dict(iterations=self.iterations, transitions=self.transitions,
                      credit=self.credit.history,
                      protection=[(c, sorted(low), sorted(high)) for c, low, high in
                                  self.credit.protection_log],
                      starts=self.starts, returns=self.returns,
                      background=bin(self.background_mask))
        (Path(folder) / f"{name}.json").write_text(json.dumps(record))

    # views for the tests
    def track_background_rises(self):
        """Keep every rise of a background job with the background jobs eligible before it."""
        self.background_rises = {}

    def context_of(self, job):
        return next((c for c in self.holding() if c.job == job), None)

    def protected_at(self, cycle):
        """The cores surely protected at a cycle, or None."""
        found = frozenset()
        for when, low, high in self.credit.protection_log:
            if when <= cycle:
                found = low & high
        return tuple(sorted(found)) or None

    def host_starts(self):
        return [s for s in self.starts if s["host"]]

    def iteration_lengths(self):
        """Cycles between two iteration pulses of one context with no other pass between."""
        return self.lengths

    def class_iterations(self, low=0, high=None):
        host = background = 0
        for cycle, _, _, _, is_host in self.iterations:
            if cycle >= low and (high is None or cycle <= high):
                if is_host:
                    host += 1
                else:
                    background += 1
        return host, background


def sign_of(interval):
    """True for a surely positive interval, False for one surely not positive, else None."""
    low, high = interval
    if low > 0:
        return True
    if high <= 0:
        return False
    return None


def bits_of(vector):
    index = 0
    while vector:
        if vector & 1:
            yield index
        vector >>= 1
        index += 1


# the top-level bench with the soft steps and the probes

class MemoCodec(codes.Codec):
    """The decoder models, with soft decodes kept by their input: background jobs of the soft
    tests share a few pages, and a 30-iteration decode of the production code is slow."""

    def __init__(self):
        self.memo = {}

    def soft_decode(self, profile, llr, budget):
        key = (id(profile), budget, hashlib.sha1(np.asarray(llr, dtype=np.int8)).hexdigest())
        if key not in self.memo:
            self.memo[key] = soft.decode_fixed(profile, llr, budget)
        return self.memo[key]


class SoftBench(SchedBench):
    """The scheduling bench with the soft-pool probes."""

    def __init__(self, dut, seed, **kwargs):
        kwargs.setdefault("codec", MemoCodec())
        super().__init__(dut, seed, **kwargs)
        if not self.model.soft_cores:
            raise BenchError("the block model follows no soft steps, because kyl_top has no "
                             "soft_eligible")
        self.probes = None

    async def start(self):
        await super().start()
        self.probes = SoftProbes(self)
        self.probes.listeners.append(kyl_cover.PoolWatch(self, self.probes))
        self.on_submit.append(self.probes.admitted)

    async def reset(self, *args, **kwargs):
        await super().reset(*args, **kwargs)
        if self.probes is not None:
            self.probes.kept.reset()

    def sample(self):
        super().sample()
        if self.probes is not None:
            self.probes.sample(self.cycle)

    # waiting on the pool
    def queued(self, job_id):
        driving = self.sub_driving is not None and self.sub_driving[0]["job"] == job_id
        return driving or any(sub["job"] == job_id for sub, _, _ in self.sub_queue)

    async def wait_job(self, job_id, limit, what=None):
        """Wait for a submitted job to be admitted and to complete."""
        await self.wait_for(lambda: job_id not in self.model.jobs and not self.queued(job_id),
                            limit, what or f"job {job_id} to complete")

    def soft_decodes(self):
        """(job, class, step, result) of every soft decode that the model decided."""
        found = []
        for job in self.admitted:
            for step in job.steps:
                result = getattr(step, "soft", None)
                if result is not None:
                    found.append((job.id, job.sub["job_class"], step.step, result))
        return found

    def check_budgets(self, budget):
        """The model's background soft decodes used their whole budget without a clean
        iteration, so each kept its core busy for the budget."""
        short = [(job, result.iterations) for job, klass, _, result in self.soft_decodes()
                 if klass != block.CLASS_HOST and (result.success or result.iterations != budget)]
        if short:
            self.error(f"background decodes ended before {budget} iterations in the model: "
                       f"{short[:6]}")


def median(values, default):
    return statistics.median(values) if values else default
