import os

import cocotb

from kyl_model import block

import codes
from sched_env import Traffic, sched_word0
from pool_env import AGE_SLACK, CTX_RUNNING, HOLDING, PRODUCTION_ITERATION, SoftBench, busy_page
from aging import Queue, credit_iterations, iteration_cycles, wait_bound

LONG = os.environ.get("KYL_LONG") == "1"

HOST_LIVE = 10
MAX_BUDGET = 30
HOST_BUDGET = 6
BACKGROUND_BUDGET = 30
# the election trees' 4 cycles between an aged key and its placement, with margin
AGED_PLACEMENT = 8


def host_dispatches(queue, low, high):
    """Cycles in the open span (low, high) at which a host job left soft_eligible."""
    found = []
    for job, klass in queue.classes.items():
        if klass == 0:
            found += [fall for _, fall in queue.intervals(job)
                      if fall is not None and low < fall < high]
    return sorted(found)


def host_gap(queue, low, high):
    """First cycle of [low, high] in which no host job is soft-eligible, or None."""
    spans = []
    for job, klass in queue.classes.items():
        if klass == 0:
            spans += [(rise, high + 1 if fall is None else fall)
                      for rise, fall in queue.intervals(job)]
    covered = low
    for rise, fall in sorted(spans):
        if rise > covered:
            break
        covered = max(covered, fall)
    return covered if covered <= high else None


async def aging_worst(dut, name, share, window, seed, max_cycles, weights=(0, 0, 0, 0),
                      aging_shift=4):
    bench = SoftBench(dut, seed=seed, max_cycles=max_cycles, cpl_ready=1.0, sreq_ready=1.0,
                      latency=(0, 8), axis_pause=0.0, sub_gap=0.0)
    await bench.start()
    code = codes.get_profile(name)
    await bench.setup({0: code}, epoch=0x47)
    probes = bench.probes
    production = name == "production"
    if not production:
        probes.iteration_limit = 300
    queue = Queue(probes)
    await bench.set_sched(word0=sched_word0(weights=weights, aging_shift=aging_shift,
                                            soft_share=share, credit_window=window))
    # cycles of eligibility after which the class 3 job's key reaches the age limit
    residual = max(0, block.AGE_LIMIT - (weights[3] << aging_shift))
    limit = 256 * window

    pages = [busy_page(bench, code, die=die) for die in range(4)]
    hosts = Traffic(bench, ids=range(0, 64))
    background = Traffic(bench, ids=range(100, 128))

    # background work alone takes the credit to its lower limit, in pairs of jobs within the
    # largest budget
    debit = -(-(limit + 1) // (256 - share))
    jobs = 2 * -(-debit // (2 * (MAX_BUDGET - 1)))
    budget = -(-debit // jobs) + 1
    for index in range(jobs):
        background.submit(pages[index % 2], profile=0, job_class=2, start_step=16,
                          iter_budget=budget)
    await bench.wait_for(lambda: probes.credit.high <= -limit,
                         20 * jobs * budget * PRODUCTION_ITERATION,
                         f"the credit to reach {-limit}")
    await bench.wait_for(lambda: not background.live, 10 * budget * PRODUCTION_ITERATION,
                         "the background jobs that took the credit down to complete")

    iteration = iteration_cycles(code)

    # host soft work on both cores, with more waiting
    running = [True]

    def submit_host(*_):
        if running[0]:
            hosts.submit(bench.rng.choice(pages), profile=0, job_class=0, start_step=16,
                         iter_budget=HOST_BUDGET)
    hosts.on_done.append(submit_host)
    for _ in range(HOST_LIVE):
        submit_host()

    def busy():
        cores = all(any(c.state == CTX_RUNNING and c.host for c in core)
                    for core in probes.contexts)
        return cores and probes.eligible & ~probes.background_mask
    await bench.wait_for(busy, 20_000, "host work running on both soft cores with more waiting")

    # the id may have served one of the jobs above
    submitted = bench.cycle
    job = background.submit(pages[3], profile=0, job_class=3, start_step=16,
                            iter_budget=BACKGROUND_BUDGET)

    def wait():
        return next((span for span in queue.intervals(job) if span[0] >= submitted), None)
    await bench.wait_for(lambda: wait() is not None, 10_000, f"job {job} to become soft-eligible")
    rise = wait()[0]

    def bound():
        return wait_bound(code, iteration, share, window, ahead=0, resident=0,
                          budget=BACKGROUND_BUDGET, shortest=HOST_BUDGET, longest=HOST_BUDGET,
                          residual=residual)
    # the credit's lower bound holds while the job is not aged, and without credit the age
    needed = credit_iterations(share, window) if share else None

    low, high = probes.credit.at(rise)
    if high > -limit:
        bench.error(f"the credit was within [{low}, {high}] when job {job} became eligible at "
                    f"cycle {rise}, not at its lower limit {-limit}")
    resident = [c for core in probes.contexts for c in core
                if c.at(rise)[0] in HOLDING and not c.at(rise)[2]]
    if resident:
        bench.error(f"background contexts held when job {job} became eligible: {resident}")

    await bench.wait_for(lambda: wait()[1] is not None, 2 * bound()[0],
                         f"job {job} to be dispatched")
    dispatch = wait()[1]
    running[0] = False
    waited = dispatch - rise
    host_iterations = sum(1 for cycle, _, _, _, host in probes.iterations
                          if host and rise < cycle < dispatch)
    limit_cycles, kind = bound()
    least = f"{needed} host iterations" if needed is not None else f"{residual} cycles"
    bench.log.info("%s, share %d, window %d, class 3 aged after %d cycles: background job %d "
                   "eligible at %d with the credit at %d, dispatched at %d after %d cycles and %d "
                   "host iterations; expected at least %s and at most %d cycles (%s, iteration "
                   "%d)", name, share, window, residual, job, rise, high, dispatch, waited,
                   host_iterations, least, limit_cycles, kind, iteration)
    gap = host_gap(queue, rise, dispatch)
    if gap is not None:
        bench.error(f"no host job was soft-eligible at cycle {gap}, so the host stream did not "
                    f"hold job {job} back")
    aged_at = residual - AGE_SLACK
    if needed is not None and host_iterations < needed and waited < aged_at:
        bench.error(f"job {job} was dispatched after {host_iterations} host iterations, but the "
                    f"credit turns positive only after {needed}")
    if needed is None and waited < aged_at:
        bench.error(f"job {job} was dispatched {waited} cycles after it became eligible, with no "
                    f"credit and before its key reached the age limit ({residual} cycles)")
    if waited > limit_cycles:
        bench.error(f"job {job} waited {waited} cycles for the soft pool, bound {kind} "
                    f"{limit_cycles}")

    # once aged, the job takes the next free context ahead of every host winner, because no
    # core holds a background context
    overtaken = host_dispatches(queue, rise + residual + AGED_PLACEMENT, dispatch)
    if overtaken:
        bench.error(f"job {job}, aged by cycle {rise + residual}, was dispatched at {dispatch} "
                    f"after host jobs dispatched at {overtaken[:6]}")
    probes.dump(f"soft_aging_{name}_{share}_{window}")
    # the jobs still in flight are left to the reset of the next test
    bench.assert_clean()


@cocotb.test()
async def test_background_wait_from_lower_limit(dut):
    """A background job that becomes eligible just after the credit reached its lower limit,
    while host soft work keeps both cores busy, is dispatched only once the credit has turned
    positive and within the aging bound, at the smallest share."""
    await aging_worst(dut, "mid", share=1, window=1, seed=641, max_cycles=100_000)


@cocotb.test()
async def test_background_wait_default_table(dut):
    """The same wait at the default share and window."""
    await aging_worst(dut, "mid", share=64, window=16, seed=642, max_cycles=100_000)


@cocotb.test()
async def test_background_wait_age_limit(dut):
    """At a share of 0 the credit never turns positive, so under a steady host stream only the
    age limit places the background job: not before its key reaches the limit, and within A_L.
    A class 3 weight term of 248 << 10 brings the limit to 8,192 cycles of eligibility."""
    await aging_worst(dut, "mid", share=0, window=16, seed=646, max_cycles=100_000,
                      weights=(0, 0, 0, 248), aging_shift=10)


# a bench runs one per test, so each long run is a test of its own
if LONG:
    @cocotb.test()
    async def test_background_wait_production_default_table(dut):
        await aging_worst(dut, "production", share=64, window=16, seed=643, max_cycles=200_000)

    @cocotb.test()
    async def test_background_wait_production_share_1(dut):
        await aging_worst(dut, "production", share=1, window=1, seed=644, max_cycles=400_000)

    @cocotb.test()
    async def test_background_wait_production_share_192(dut):
        """Above a share of 128, where both cores are protected once the credit is positive."""
        await aging_worst(dut, "production", share=192, window=16, seed=645,
                          max_cycles=200_000)
