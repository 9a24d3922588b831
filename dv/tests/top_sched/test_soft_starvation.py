import collections
import time

import cocotb
import numpy as np

from kyl_model import profile_gen, soft
from kyl_model.block import STATUS_NAMES

import codes
from bench import Page
from sched_env import ALL_CLASSES, Traffic, sched_word0
from pool_env import CTX_LOADING, DEFAULT_MAP, FILL_BOUND, LOADED_STATES, SoftBench
from aging import CANCEL, ELECTION, iteration_cycles

SHORT = 0
PRODUCTION = 1
# a code of 512 bits, whose host soft attempts load in a few cycles
SHORT_CODE = dict(z=64, mb=4, nb=8, kb=4, user_bytes=20, meta_bytes=8)

HOST_LIVE = 14
HOST_BUDGET = 3
BACKGROUND_BUDGET = 12
BACKGROUND_IDS = range(100, 128)
STREAM_LEAD = 3000
SHARE = 64
WINDOW = 16
# a weight term of 255 << 11 is past the age limit, so every background winner is aged at once
BACKGROUND_WEIGHTS = (0, 255, 255, 255)
AGING_SHIFT = 11
LATENCY = (2, 12)
HOST_DIES = 12
BACKGROUND_DIE = 15
HOST_ONLY = 0x1
BACKGROUND_ONLY = 0xE
# host pages of each iteration count that the stream draws from
PAGES_PER_KIND = 6

# after a missed bound the host stream stops and the job is given this long to complete
AFTER_STOP = 20_000
# completion of every job left once the stream stops
DRAIN_CYCLES = 40_000


def short_profile():
    return profile_gen.make_profile(
        "short", weights=[3] * SHORT_CODE["kb"], seed=21,
        command="dv/tests/top_sched/test_soft_starvation.py", **SHORT_CODE,
        **codes.SMALL_DECODER)


def sensed_page(bench, profile, x, user, meta, sensings, die):
    key = (die, bench.next_page)
    bench.next_page += 1
    reads = {(0, index): bits for index, bits in enumerate(sensings)}
    bench.pages[key] = Page(profile, x, user, meta, reads, {"default": 0.0},
                            seed=bench.seed * 100003 + key[1])
    return key


def soft_attempt_page(bench, profile, iterations, budget, rates, right_where_first_wrong, die,
                      tries=40):
    """A page whose three sensings the model's soft decode corrects in exactly this many
    iterations. rates are the error rates of the three sensings; with right_where_first_wrong
    sensings 1 and 2 are right wherever sensing 0 is wrong."""
    llr_map = soft.LlrMap(*DEFAULT_MAP)
    for _ in range(tries):
        user = bench.nprng.integers(0, 256, profile.user_bytes, dtype=np.uint8).tobytes()
        meta = bench.nprng.integers(0, 256, profile.meta_bytes, dtype=np.uint8).tobytes()
        x = codes.encode(profile, user, meta)
        sensings = [codes.flip_at_rate(x, rate, bench.nprng) if rate else x.copy()
                    for rate in rates]
        if right_where_first_wrong:
            wrong = sensings[0] != x
            for later in sensings[1:]:
                later[wrong] = x[wrong]
        result = bench.codec.soft_decode(profile, llr_map.map_three(*sensings), budget)
        if not result.success or result.iterations != iterations or \
                not np.array_equal(result.x, x) or \
                not bench.codec.check(profile, result.x, sensings[0]).crc_ok:
            continue
        return sensed_page(bench, profile, x, user, meta, sensings, die)
    raise AssertionError(f"no page of {profile.name} converging in {iterations} iterations in "
                         f"{tries} tries")


# the completion queue and ring path after the last data write, as in the protected-core tests
COMPLETION_PATH = 200


def starvation_bound(production):
    """Cycles from the first soft eligibility of the background job after its read to its
    completion: the age bound A_L of Kyllini-LDPC soft pool, section Background wait, for each of
    two waits (its load is cancelled for a host launch at most once), with nothing ahead (a = r =
    0) and every winner aged at once, the cancelled load, the hold of the context that ends in
    its decode, for I = 1 pass, and its output. Host decodes have budgets of B = 3 and every
    figure is that of the production profile, which is the longer of the two."""
    iteration = iteration_cycles(production)
    count_pass = production.soft_count + 8
    load = max(production.nb + 9, 3 * production.beats + 8) + CANCEL
    free = (HOST_BUDGET + 1) * iteration + count_pass + load + FILL_BOUND + ELECTION
    loads = 4 * (load + FILL_BOUND)

    def held(passes):
        return (passes + 1) * (free + iteration) + loads
    wait = ELECTION + held(0) + free
    output = production.beats + COMPLETION_PATH
    return 2 * wait + loads + ELECTION + held(1) + output


class Span:
    """Per-cycle record of the host stream while the background job is live: cycles in which no
    host job is soft-eligible."""

    def __init__(self, bench):
        self.bench = bench
        self.open = None
        self.host_gaps = 0
        bench.probes.cycle_hooks.append(self.sample)

    def sample(self, cycle):
        if self.open is None:
            return
        probes = self.bench.probes
        if not probes.eligible & ~probes.background_mask:
            self.host_gaps += 1


async def starvation(dut, seed, masks=None):
    wall = time.monotonic()
    bench = SoftBench(dut, seed=seed, max_cycles=200_000, cpl_ready=1.0, sreq_ready=1.0,
                      latency=LATENCY, axis_pause=0.0, axi_pause=0.0, sub_gap=0.0)
    await bench.start()
    short = short_profile()
    production = codes.get_profile("production")
    await bench.setup({SHORT: short, PRODUCTION: production}, epoch=0x5A)
    await bench.set_sched(word0=sched_word0(weights=BACKGROUND_WEIGHTS, aging_shift=AGING_SHIFT,
                                            soft_share=SHARE, credit_window=WINDOW),
                          masks=masks or ALL_CLASSES)
    probes = bench.probes
    span = Span(bench)

    pages = {iterations: [soft_attempt_page(bench, short, iterations, HOST_BUDGET,
                                            (0.03, 0.03, 0.0 if iterations == 1 else 0.02),
                                            False, die=index % HOST_DIES)
                          for index in range(PAGES_PER_KIND)]
             for iterations in (1, 2)}
    background_page = soft_attempt_page(bench, production, 1, BACKGROUND_BUDGET,
                                        (0.01, 0.01, 0.0), True, die=BACKGROUND_DIE)

    hosts = Traffic(bench, ids=range(0, BACKGROUND_IDS.start))
    background = Traffic(bench, ids=BACKGROUND_IDS)
    running = [True]

    def submit_host(*_):
        if running[0]:
            iterations = bench.rng.choice((1, 2))
            hosts.submit(bench.rng.choice(pages[iterations]), profile=SHORT, job_class=0,
                          start_step=16, iter_budget=bench.rng.randint(iterations, HOST_BUDGET))
    hosts.on_done.append(submit_host)
    for _ in range(HOST_LIVE):
        submit_host()
    stream_start = bench.cycle
    await bench.cycles(STREAM_LEAD)

    klass = bench.rng.choice((1, 2, 3))
    job_id = background.submit(background_page, profile=PRODUCTION, job_class=klass,
                               start_step=16, iter_budget=BACKGROUND_BUDGET)
    submitted = bench.cycle
    span.open = submitted

    def read_end():
        job = bench.model.jobs.get(job_id)
        if job is None or not job.steps:
            return None
        return job.steps[-1].read_in_cycle
    await bench.wait_for(lambda: read_end() is not None, 5_000,
                         f"the read of background job {job_id} to end")
    job = bench.model.jobs[job_id]
    read_in = read_end()

    def first_rise():
        return next((cycle for cycle, level in probes.edges.get(job_id, [])
                     if level and cycle >= read_in), None)
    await bench.wait_for(lambda: first_rise() is not None, 1_000,
                         f"background job {job_id} to become soft-eligible after its read")
    rise = first_rise()
    bound = starvation_bound(production)
    bench.max_cycles = rise + bound + AFTER_STOP + DRAIN_CYCLES

    while not job.sub.get("completed") and bench.cycle - rise <= bound:
        await bench.cycles(1)
    completed = job.sub.get("completed")
    stopped = bench.cycle
    running[0] = False
    span.open = None

    def host_decodes(low, high):
        return sum(1 for cycle, done in bench.completions
                   if done.host and low < cycle <= high)

    def record(until):
        dispatches = [cycle for cycle, level in probes.edges.get(job_id, [])
                      if not level and cycle <= until]
        returns = [cycle for cycle, returned in probes.returns
                   if returned == job_id and cycle <= until]
        # a load ends where the context leaves loading with the job, cancelled where it goes free
        loads = [entry[0] for entry in probes.transitions
                 if entry[5] == job_id and entry[3] == CTX_LOADING and
                 entry[4] in LOADED_STATES and entry[0] <= until]
        return (f"background job {job_id} (class {klass}) read in at cycle {read_in}, "
                f"soft-eligible from cycle {rise}, dispatched {len(dispatches)} times, its "
                f"load cancelled {len(returns)} times and finished {len(loads)} times by cycle "
                f"{until}; {host_decodes(rise, until)} host decodes and {span.host_gaps} cycles "
                f"without a soft-eligible host job while the stream ran"), loads
    if completed:
        seen, loads = record(job.complete_cycle)
        bench.log.info("%s; completed %d cycles after its eligibility and %d after its read, "
                       "bound %d", seen, job.complete_cycle - rise, job.complete_cycle - read_in,
                       bound)
    else:
        seen, _ = record(stopped)
        bench.error(f"{seen}; not completed within {bound} cycles of its eligibility while the "
                    f"host stream went on")
        await bench.wait_for(lambda: job.sub.get("completed"), AFTER_STOP,
                             f"background job {job_id} to complete after the host stream stopped")
        seen, loads = record(job.complete_cycle)
        bench.log.info("%s; completed %d cycles after the host stream stopped", seen,
                       job.complete_cycle - stopped)
    if not loads:
        bench.error(f"background job {job_id} completed with no load of it seen to finish")
    statuses = collections.Counter(STATUS_NAMES.get(done.completion["status"], "?")
                                   for _, done in bench.completions
                                   if done.host and done.completion)
    bench.log.info("host completions by status %s from cycle %d", dict(statuses), stream_start)
    probes.dump(f"soft_starvation_{'masks' if masks else 'open'}")
    await bench.finish()
    bench.log.info("%d cycles in %.0f s", bench.cycle, time.monotonic() - wall)


@cocotb.test()
async def test_background_beside_short_host_stream(dut):
    """A background soft attempt on the production profile completes beside fourteen host soft
    attempts of a 512-bit code that stay live throughout, within the bound of the background
    wait plus its load and decode."""
    await starvation(dut, seed=701)


@cocotb.test()
async def test_background_beside_short_host_stream_split_masks(dut):
    """The same with soft core 6 allowed host work only and soft core 7 background work only,
    which shields neither core, because the LLR generator is shared."""
    await starvation(dut, seed=702, masks=[0xF] * 6 + [HOST_ONLY, BACKGROUND_ONLY])
