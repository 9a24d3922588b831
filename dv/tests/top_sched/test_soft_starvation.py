import collections
import time

import cocotb
import numpy as np

from kyl_model import block, profile_gen, soft
from kyl_model.block import STATUS_NAMES, STATUS_OK

import codes
from bench import OUTPUT_SLACK, Page
from sched_env import ALL_CLASSES, Traffic, sched_word0
from pool_env import CTX_LOADING, DEFAULT_MAP, LOADED_STATES, SoftBench
from aging import (ELECTION, count_pass, fill_cycles, iteration_cycles, load_cycles,
                   wait_bound)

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


# the job table's take of a return until the job is soft-eligible again, which no document
# gives, allowed as much as the election and dispatch latency
RETURN_TAKE = ELECTION
# the completion queue and ring path after the last data write, as in the protected-core tests
COMPLETION_PATH = 200


class Bounds:
    """Bounds on the background job from Kyllini-LDPC soft pool, section Background wait, with
    the test's figures: no background job ahead of it or in a context (a = r = 0, so I = 0), a
    key past the age limit at every rise (no L term), host budgets of b = 1 to B = 3, and T_it,
    T_cp, T_llr and T_fill of the production profile, the longer of the two. A wait is within the
    smaller of A and A_L. The cancelled load ends within E + 4 T_llr of its dispatch. From the
    dispatch of the kept load the job holds its context for at most T_r with I = 1, its one
    pass, after E for the launch, and its output and record follow."""

    def __init__(self, production, cores):
        iteration = iteration_cycles(production)
        load = load_cycles(production)
        fill = fill_cycles(production)
        self.wait, self.kind = wait_bound(production, iteration, SHARE, WINDOW, ahead=0,
                                          resident=0, budget=0, shortest=1,
                                          longest=HOST_BUDGET, cores=cores, residual=0)
        self.cancelled = ELECTION + 4 * load
        free = (HOST_BUDGET + 1) * iteration + count_pass(production) + load + fill + ELECTION
        held = 2 * (free + iteration) + 4 * (load + fill)
        output = production.beats + OUTPUT_SLACK + COMPLETION_PATH
        self.decode = ELECTION + held + output
        self.total = 2 * self.wait + self.cancelled + RETURN_TAKE + self.decode

    def __str__(self):
        return (f"{self.kind} {self.wait} a wait, {self.cancelled} the cancelled load, "
                f"{self.decode} the kept load to the completion, {self.total} in all")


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
    if job.expected is None or job.expected["status"].exact != STATUS_OK:
        bench.error(f"the model does not decode background job {job_id} ok at once")
    cores = len(block.protectable_cores(block.sched_word1(masks or ALL_CLASSES)))
    bounds = Bounds(production, cores)
    bench.max_cycles = rise + bounds.total + AFTER_STOP + DRAIN_CYCLES

    while not job.sub.get("completed") and bench.cycle - rise <= bounds.total:
        await bench.cycles(1)
    completed = job.sub.get("completed")
    stopped = bench.cycle
    running[0] = False
    span.open = None

    def host_decodes(low, high):
        return sum(1 for cycle, done in bench.completions
                   if done.host and low < cycle <= high)

    def events(until):
        """Rises, dispatches, hand-backs and finished loads of the job up to a cycle."""
        edges = [(cycle, level) for cycle, level in probes.edges.get(job_id, [])
                 if rise <= cycle <= until]
        handbacks = [entry[0] for entry in probes.kept.log
                     if entry[1] == job_id and rise <= entry[0] <= until]
        # a load ends where the context leaves loading with the job
        loads = [entry[0] for entry in probes.transitions
                 if entry[5] == job_id and entry[3] == CTX_LOADING and
                 entry[4] in LOADED_STATES and rise <= entry[0] <= until]
        return ([cycle for cycle, level in edges if level],
                [cycle for cycle, level in edges if not level], handbacks, loads)

    def record(until):
        rises, dispatches, handbacks, loads = events(until)
        return (f"background job {job_id} (class {klass}) read in at cycle {read_in}, "
                f"soft-eligible at cycles {rises[:4]}, dispatched {len(dispatches)} times, "
                f"handed back {len(handbacks)} times and its load finished {len(loads)} times "
                f"by cycle {until}; {host_decodes(rise, until)} host decodes and "
                f"{span.host_gaps} cycles without a soft-eligible host job while the stream ran")
    if completed:
        end = job.complete_cycle
        bench.log.info("%s; completed %d cycles after its eligibility and %d after its read; "
                       "bounds %s", record(end), end - rise, end - read_in, bounds)
    else:
        bench.error(f"{record(stopped)}; not completed within {bounds.total} cycles of its "
                    f"eligibility while the host stream went on")
        await bench.wait_for(lambda: job.sub.get("completed"), AFTER_STOP,
                             f"background job {job_id} to complete after the host stream stopped")
        end = job.complete_cycle
        bench.log.info("%s; completed %d cycles after the host stream stopped", record(end),
                       end - stopped)

    # each stretch against its bound, while the stream went on
    rises, dispatches, handbacks, loads = events(min(end, stopped))
    if len(handbacks) > 1:
        bench.error(f"background job {job_id} was handed back {len(handbacks)} times before it "
                    f"finished a load, at cycles {handbacks[:6]} and on")
    for number, (up, placed) in enumerate(zip(rises, dispatches)):
        if placed - up > bounds.wait:
            bench.error(f"wait {number + 1} of background job {job_id} took {placed - up} "
                        f"cycles, bound {bounds.kind} {bounds.wait}")
    for placed, back in zip(dispatches, handbacks):
        if back - placed > bounds.cancelled:
            bench.error(f"the cancelled load of background job {job_id} was handed back "
                        f"{back - placed} cycles after its dispatch, bound {bounds.cancelled}")
    takes = [up - back for back, up in zip(handbacks, rises[1:])]
    if completed and dispatches and end - dispatches[-1] > bounds.decode:
        bench.error(f"background job {job_id} completed {end - dispatches[-1]} cycles after the "
                    f"dispatch of its kept load, bound {bounds.decode}")
    if completed and not loads:
        bench.error(f"background job {job_id} completed with no load of it seen to finish")
    waits = [placed - up for up, placed in zip(rises, dispatches)]
    loads_cut = [back - placed for placed, back in zip(dispatches, handbacks)]
    bench.log.info("%d waits of at most %s cycles, %d cancelled loads of at most %s, returns "
                   "taken in at most %s, kept load to the completion %s cycles; loads %s",
                   len(waits), max(waits, default=None), len(loads_cut),
                   max(loads_cut, default=None), max(takes, default=None),
                   end - dispatches[-1] if dispatches else None, probes.kept.summary())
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
