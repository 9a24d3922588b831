
from kyl_model import block, soft

import codes
from sched_env import Traffic, sched_word0
from pool_env import (DEFAULT_MAP, PRODUCTION_ITERATION, SoftBench, busy_page, median)
from aging import ELECTION, Queue, aging_applies, aging_bound, load_cycles

HOST_LIVE = 8
BACKGROUND_LIVE = 6
BUDGET = 30
WINDOW = 16

# the delivered share of the soft-pool document, and a short form on the Z = 128 code
LONG_FORM = dict(code="production", warm_up=512, iterations=2048)
SHORT_FORM = dict(code="mid", warm_up=128, iterations=512)

# preemption points of a protected core with both kinds of work that the model must have judged
LEAST_ALTERNATIONS = 20


def share_tolerance(iterations, code, iteration):
    """The bound of the section Delivered share on |b - s N / 256|, as a part of N, with g the
    passes against the credit that one job end can cost on this profile."""
    passes = 1 + (ELECTION + load_cycles(code)) // iteration
    bound = passes * (iterations / 30 + 4) + iterations / 120 + 5 + iterations / 1024
    return bound / iterations


def quick_page(bench, profile, die):
    """A clean page whose three-sense soft decode converges in its first iteration."""
    key = bench.new_page(profile, rber=0.0, die=die)
    x = bench.pages[key].x
    result = soft.decode_fixed(profile, soft.LlrMap(*DEFAULT_MAP).map_three(x, x, x), BUDGET)
    if not result.success or result.iterations != 1:
        raise AssertionError(f"a clean page decodes in {result.iterations} iterations, not one")
    return key


class Steady:
    """Cycles of the window in which the steady load of the section Delivered share is broken:
    no host job or no background job soft-eligible."""

    def __init__(self, probes):
        self.probes = probes
        self.on = False
        self.cycles = 0
        self.no_host = 0
        self.no_background = 0
        probes.cycle_hooks.append(self.sample)

    def sample(self, cycle):
        if not self.on:
            return
        probes = self.probes
        self.cycles += 1
        if not probes.eligible & ~probes.background_mask:
            self.no_host += 1
        if not probes.eligible & probes.background_mask:
            self.no_background += 1


async def share_run(dut, share, seed, long, quick_hosts=False):
    form = LONG_FORM if long else SHORT_FORM
    code = codes.get_profile(form["code"])
    iteration = PRODUCTION_ITERATION if form["code"] == "production" else 300
    span = form["warm_up"] + form["iterations"]
    max_cycles = 20_000 + span * iteration
    bench = SoftBench(dut, seed=seed, max_cycles=max_cycles, cpl_ready=1.0, sreq_ready=1.0,
                      latency=(0, 8), axis_pause=0.0, sub_gap=0.0)
    await bench.start()
    await bench.setup({0: code}, epoch=0x21)
    probes = bench.probes
    probes.iteration_limit = iteration
    queue = Queue(probes)
    steady = Steady(probes)
    await bench.set_sched(word0=sched_word0(soft_share=share, credit_window=WINDOW))
    taken = bench.apb_commit_cycles[-1]

    pages = [busy_page(bench, code, die=die) for die in range(4)]
    host_pages = [quick_page(bench, code, die=4 + die) for die in range(4)] if quick_hosts \
        else pages
    hosts = Traffic(bench, ids=range(0, 40))
    background = Traffic(bench, ids=range(40, 128))
    running = [True]

    def submit_host(*_):
        if running[0]:
            hosts.submit(bench.rng.choice(host_pages), profile=0, job_class=0, start_step=16,
                         iter_budget=BUDGET)

    def submit_background(*_):
        if running[0]:
            background.submit(bench.rng.choice(pages), profile=0,
                              job_class=bench.rng.choice([2, 3]), start_step=16,
                              iter_budget=BUDGET)
    hosts.on_done.append(submit_host)
    background.on_done.append(submit_background)
    for _ in range(BACKGROUND_LIVE):
        submit_background()
    for _ in range(HOST_LIVE):
        submit_host()

    def counted():
        return sum(probes.class_iterations(taken))

    await bench.wait_for(lambda: counted() >= form["warm_up"], form["warm_up"] * iteration,
                         f"{form['warm_up']} soft iterations after the share took effect")
    start = bench.cycle
    choices_before = dict(probes.choices)
    steady.on = True
    await bench.wait_for(lambda: counted() >= span, form["iterations"] * iteration,
                         f"{form['iterations']} soft iterations in the window")
    steady.on = False
    end = bench.cycle
    running[0] = False

    name = f"soft_share_{'quick_' if quick_hosts else ''}{share}"
    probes.dump(name)
    in_window = [entry for entry in probes.iterations if start < entry[0] <= end]
    total = len(in_window)
    background_iterations = sum(1 for entry in in_window if not entry[4])
    measured = background_iterations / total if total else 0.0
    lengths = probes.iteration_lengths()
    tolerance = share_tolerance(total, code, max(lengths, default=iteration))
    alternations = probes.choices.get("alternating", 0) - choices_before.get("alternating", 0)
    bench.log.info("share %d/256 (%.3f), %s hosts on the %s code: %d background of %d "
                   "iterations in cycles %d to %d, delivered %.3f, tolerance %.3f; steady load "
                   "broken in %d (no host) and %d (no background) of %d cycles; iteration %d "
                   "cycles; preemption points %s", share, share / 256,
                   "one-iteration" if quick_hosts else "busy", form["code"],
                   background_iterations, total, start, end, measured, tolerance, steady.no_host,
                   steady.no_background, steady.cycles, median(lengths, 0),
                   probes.choice_summary())
    error = measured - share / 256
    if quick_hosts and share <= block.ONE_CORE_SHARE:
        if error < -tolerance:
            bench.error(f"delivered share {measured:.3f} below {share}/256 less {tolerance:.3f}")
    elif abs(error) > tolerance:
        bench.error(f"delivered share {measured:.3f} over {total} iterations, programmed "
                    f"{share}/256 = {share / 256:.3f}, tolerance {tolerance:.3f}")
    if steady.no_host or steady.no_background:
        bench.error(f"scene not held: in {steady.no_host} cycles no host job and in "
                    f"{steady.no_background} no background job was soft-eligible")
    bench.check_budgets(BUDGET)
    if share and alternations < LEAST_ALTERNATIONS:
        bench.error(f"only {alternations} preemption points of a protected core with host and "
                    f"background work were judged, at least {LEAST_ALTERNATIONS}")

    # the background wait of the soft-pool document, with both contexts' jobs ahead as well
    slowest = max(lengths, default=iteration)
    worst = None
    waits = queue.waits(start, end)
    for job, rise, dispatch, ahead in waits:
        bound = aging_bound(code, slowest, share, WINDOW, ahead, resident=2, budget=BUDGET,
                            shortest=1 if quick_hosts else BUDGET, longest=BUDGET)
        if bound is None or dispatch is None or not aging_applies(share, WINDOW, BUDGET):
            continue
        waited = dispatch - rise
        if worst is None or waited > worst[0]:
            worst = (waited, job, ahead, bound)
        if waited > bound:
            bench.error(f"background job {job} waited {waited} cycles for the soft pool with "
                        f"{ahead} background jobs ahead of it, bound A {bound}")
    if not aging_applies(share, WINDOW, BUDGET):
        bench.log.info("background wait not judged: A is stated for windows of at least "
                       "B s / 128 = %.1f iterations, the window is %d", BUDGET * share / 128,
                       WINDOW)
    elif worst is not None:
        bench.log.info("%d background waits, longest %d cycles (job %d, %d ahead, bound %d); "
                       "iteration at most %d cycles", len(waits), *worst, slowest)

    # the jobs still live are aborted rather than decoded to the end, to keep the run short
    for job in sorted(hosts.live | background.live):
        if job in bench.model.jobs:
            await bench.write(block.REG_ABORT, job)
    await bench.finish()
