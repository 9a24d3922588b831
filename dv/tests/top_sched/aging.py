import math

from kyl_model import block
from kyl_model.block import TABLE_SCHED

from sched_env import SCHED0

# election and dispatch latency of the start bound
ELECTION = 240
# rest of a fill already on the bus, at most 2 + 256 words
FILL_AHEAD = 258
# a host load that must first cancel a background load
CANCEL = 6


def soft_attempt_cycles(profile):
    """A soft-attempt load alone, from the LLR generator's load times."""
    return max(profile.nb + 9, 3 * profile.beats + 8)


def load_cycles(profile, kept=None):
    """T_llr of a soft-attempt load of the profile: the load itself behind the rest of a kept
    background soft attempt that started in the cycle of its launch, of the profile kept (the
    same by default), which is longer than the cancel of a load that is not kept."""
    ahead = soft_attempt_cycles(kept or profile) - 1
    return soft_attempt_cycles(profile) + max(ahead, CANCEL)


def fill_cycles(profile):
    return 2 + -(-profile.soft_count // 4) + FILL_AHEAD


def count_pass(profile):
    return profile.soft_count + 10


def iteration_cycles(profile):
    """Cycles from the start of a soft pass to the next, by the rules of Kyllini-LDPC soft core,
    section Cycle counts. Circulants issue in list order, one a cycle from the cycle after the
    start. A circulant waits for the write-back of its column by an earlier layer, which for
    position p of a layer whose last circulant issued in L comes in W4 of cycle L + 9 + p. The
    last circulant of a layer waits for the close of the layer before, d + 1 cycles after that
    layer's last issue, and the next pass starts d + 10 cycles after the last issue of the pass.
    This gives the iterations of the document's table (659, 663 and 657 cycles)."""
    layers, layer = [], []
    for (_, column, _), last in zip(profile.soft_list, profile.soft_last_flags()):
        layer.append(column)
        if last:
            layers.append(layer)
            layer = []
    written = {}
    issue = 1
    closed = 0
    for layer in layers:
        for position, column in enumerate(layer):
            issue = max(issue, written.get(column, 0))
            if position == len(layer) - 1:
                issue = max(issue, closed)
            issue += 1
        last = issue - 1
        for position, column in enumerate(layer):
            written[column] = last + 10 + position
        closed = last + len(layer) + 1
    return last + len(layers[-1]) + 10


def aging_bound(profile, iteration, share, window, ahead, resident, budget, shortest, longest,
                cores=block.NUM_SOFT):
    """Cycles from a background job becoming soft-eligible to its dispatch under steady host soft
    work: ahead jobs placed before it, resident background jobs in contexts, budget the largest
    of their iteration budgets, shortest and longest the budgets of the decodes in the pool."""
    if share == 0 or window == 0:
        return None
    gap = count_pass(profile) + load_cycles(profile) + fill_cycles(profile) + ELECTION
    per_iteration = iteration + gap / shortest
    slot = (longest + 1) * iteration + gap
    credit = -(-(256 * window + 1) // (2 * share))
    queue = (ahead + resident) * budget * 256 / background_rate(share, cores)
    return math.ceil(ELECTION + per_iteration * (credit + queue) + (ahead + 1) * slot)


def age_bound(profile, iteration, ahead, budget, longest, residual=block.AGE_LIMIT):
    """A_L, the age bound of the background wait for every share and window: ahead jobs placed
    before it, budget the largest iteration budget of those jobs and of the background job held
    at the limit, longest that of the decodes in the pool, and residual the cycles of eligibility
    after which the job's key reaches the age limit (the limit less its weight term)."""
    load = load_cycles(profile)
    fill = fill_cycles(profile)
    free = (longest + 1) * iteration + count_pass(profile) + load + fill + ELECTION
    held = (budget + 1) * (free + iteration) + 4 * (load + fill)
    return residual + ELECTION + (ahead + 1) * (held + free)


def wait_bound(profile, iteration, share, window, ahead, resident, budget, shortest, longest,
               cores=block.NUM_SOFT, residual=block.AGE_LIMIT):
    """The smaller of the background-wait bounds that apply, with the name of the one taken: the
    credit bound A where it is stated, else the age bound A_L."""
    bounds = [(age_bound(profile, iteration, ahead, budget, longest, residual), "A_L")]
    if cores and aging_applies(share, window, longest):
        credit = aging_bound(profile, iteration, share, window, ahead, resident, budget, shortest,
                             longest, cores)
        if credit is not None:
            bounds.append((credit, "A"))
    return min(bounds)


def background_rate(share, cores=block.NUM_SOFT):
    """u, the background iterations per 256 iterations of the protected cores together, with
    cores the soft cores that the class masks allow background work."""
    return block.protected_limit(share, cores) * block.core_target(share, cores)


def aging_applies(share, window, longest):
    """A assumes no credit cut at the upper limit, which needs a window of B s / 128."""
    return share > 0 and window * 128 >= longest * share


def credit_iterations(share, window):
    """Host iterations that turn a credit at its lower limit positive."""
    return 256 * window // share + 1


class Queue:
    """Background waits for the soft pool from the edges of soft_eligible, and the jobs that the
    class weight plus age order puts ahead of each."""

    def __init__(self, probes):
        self.probes = probes
        self.classes = {}
        probes.bench.on_submit.append(self.admitted)

    def admitted(self, sub, kind, job):
        if kind == "admitted":
            self.classes[sub["job"]] = sub["job_class"]

    def intervals(self, job):
        """(rise, fall) of each time the job was soft-eligible; fall is None while it still is."""
        spans = []
        for cycle, level in self.probes.edges.get(job, []):
            if level:
                spans.append([cycle, None])
            elif spans and spans[-1][1] is None:
                spans[-1][1] = cycle
        return [tuple(span) for span in spans]

    def weight_term(self, job):
        table = self.probes.bench.model.tables[TABLE_SCHED]
        fields = SCHED0.unpack(table.words[table.current][0])
        return fields[f"weight{self.classes[job]}"] << fields["aging_shift"]

    def waits(self, low, high):
        """(job, rise, dispatch, ahead) of every background wait that began in [low, high]."""
        jobs = [job for job in self.probes.edges if job in self.classes and self.classes[job]]
        found = []
        for job in jobs:
            for rise, fall in self.intervals(job):
                if low <= rise <= high:
                    found.append((job, rise, fall, self.ahead(job, rise, fall, jobs)))
        return found

    def ahead(self, job, rise, fall, jobs):
        """Waits of other background jobs that overlap this one and come first by key, then id;
        two waiting jobs age alike, so their order is fixed by weight term minus since."""
        mine = self.weight_term(job) - rise
        count = 0
        for other in jobs:
            if other == job:
                continue
            term = self.weight_term(other)
            for since, until in self.intervals(other):
                if fall is not None and since >= fall:
                    continue
                if until is not None and until <= rise:
                    continue
                theirs = term - since
                if theirs > mine or (theirs == mine and other < job):
                    count += 1
        return count
