import cocotb

from kyl_model import soft

import codes
from sched_env import ALL_CLASSES, Traffic, sched_word0
from pool_env import (CTX_LOADED, CTX_RUNNING, DEFAULT_MAP, HOLDING, SoftBench, busy_page,
                      median)
from aging import Queue, aging_bound

HOST_ONLY_SOFT = [0xF] * 6 + [0x1, 0x1]
HOST_LIVE = 8
BACKGROUND_LIVE = 4
HOST_BUDGET = 6
BACKGROUND_BUDGET = 30
# the aging bound needs a window that holds the credit of a host decode on each core
WINDOW = 8
SETTLE = 5_000
SHORT_MEASURE = 25_000
LONG_MEASURE = 120_000
# the scene holds when host work sits on both cores and background work waits in this part of
# the samples of the measured window
SCENE_PART = 0.9
# preemption points of a protected core with both kinds of work that the model must have judged
LEAST_ALTERNATIONS = 20


def quick_page(bench, profile, die):
    """A clean page whose three-sense soft decode converges in one iteration, by the model."""
    key = bench.new_page(profile, rber=0.0, die=die)
    x = bench.pages[key].x
    result = soft.decode_fixed(profile, soft.LlrMap(*DEFAULT_MAP).map_three(x, x, x), HOST_BUDGET)
    if not result.success or result.iterations != 1:
        raise AssertionError(f"a clean page decodes in {result.iterations} iterations, not one")
    return key


def share_tolerance(window, iterations):
    return 2 * window / max(iterations, 1) + 0.05


async def share_run(dut, share, seed, long, window=WINDOW, quick_hosts=False):
    measure = LONG_MEASURE if long else SHORT_MEASURE
    bench = SoftBench(dut, seed=seed, max_cycles=60_000 + 2 * SETTLE + 3 * measure,
                      cpl_ready=1.0, sreq_ready=1.0, latency=(0, 8), axis_pause=0.0, sub_gap=0.0)
    await bench.start()
    code = codes.get_profile("mid")
    await bench.setup({0: code}, epoch=0x21)
    probes = bench.probes
    probes.iteration_limit = 300
    queue = Queue(probes)
    word0 = sched_word0(soft_share=share, credit_window=window)
    await bench.set_sched(word0=word0, masks=HOST_ONLY_SOFT)

    pages = [busy_page(bench, code, die=die) for die in range(4)]
    host_pages = [quick_page(bench, code, die=4 + die) for die in range(4)] if quick_hosts \
        else pages
    hosts = Traffic(bench, ids=range(0, 40))
    background = Traffic(bench, ids=range(40, 128))
    running = [True]

    def submit_host(*_):
        if running[0]:
            hosts.submit(bench.rng.choice(host_pages), profile=0, job_class=0, start_step=16,
                         iter_budget=HOST_BUDGET)

    def submit_background(*_):
        if running[0]:
            background.submit(bench.rng.choice(pages), profile=0,
                              job_class=bench.rng.choice([2, 3]), start_step=16,
                              iter_budget=BACKGROUND_BUDGET)
    hosts.on_done.append(submit_host)
    background.on_done.append(submit_background)
    for _ in range(BACKGROUND_LIVE):
        submit_background()
    for _ in range(HOST_LIVE):
        submit_host()

    # background work waits behind masks while host iterations fill the credit
    limit = 256 * window
    if share:
        await bench.wait_for(lambda: probes.credit.low >= limit, 60_000,
                             f"the credit to saturate at {limit}")
    else:
        await bench.wait_for(lambda: probes.class_iterations()[0] >= 20, 60_000,
                             "host iterations with background work masked off")
    saturated_at = bench.cycle
    await bench.set_sched(masks=ALL_CLASSES)
    opened = bench.apb_commit_cycles[-1]

    # samples of the scene: host work held on each core, a background job waiting, and both
    # cores holding background work beside host work while the credit is positive
    samples = []
    both = []

    def beside(core):
        states = probes.contexts[core]
        return any(c.state == CTX_RUNNING and not c.host for c in states) and \
            any(c.state in (CTX_LOADED, CTX_RUNNING) and c.host for c in states)

    async def watch():
        while running[0]:
            hosts_held = [any(c.state in HOLDING and c.host for c in core)
                          for core in probes.contexts]
            waiting = bool(probes.eligible & probes.background_mask)
            samples.append((bench.cycle, all(hosts_held), waiting))
            if beside(0) or beside(1):
                loaded = [any(c.state == CTX_LOADED and c.host for c in core)
                          for core in probes.contexts]
                hold = [any(c.holding and not c.host for c in core) for core in probes.contexts]
                if all(hold) and any(loaded) and probes.credit.low > 0:
                    both.append(bench.cycle)
            await bench.cycles(16)
    watcher = cocotb.start_soon(watch())

    await bench.cycles(SETTLE)
    start = bench.cycle
    choices_before = dict(probes.choices)
    await bench.cycles(measure)
    end = bench.cycle
    running[0] = False
    watcher.cancel()

    probes.dump(f"soft_share_{share}{'_quick' if quick_hosts else ''}")
    host_iterations, background_iterations = probes.class_iterations(start, end)
    total = host_iterations + background_iterations
    measured = background_iterations / total if total else 0.0
    tolerance = share_tolerance(window, total)
    lengths = probes.iteration_lengths()
    iteration = median(lengths, 120)
    inside = [s for s in samples if start <= s[0] <= end]
    hosts_part = sum(1 for s in inside if s[1]) / max(len(inside), 1)
    waiting_part = sum(1 for s in inside if s[2]) / max(len(inside), 1)
    alternations = probes.choices.get("alternating", 0) - choices_before.get("alternating", 0)
    bench.log.info("share %d/256 (%.3f), window %d, %s hosts: %d host and %d background "
                   "iterations in cycles %d to %d, background share %.3f, tolerance %.3f; credit "
                   "saturated at %d, masks opened at %d, clamped %d times; iteration %d cycles; "
                   "host work on both cores in %.3f and background waiting in %.3f of the "
                   "samples; preemption points %s", share, share / 256, window,
                   "one-iteration" if quick_hosts else "busy", host_iterations,
                   background_iterations, start, end, measured, tolerance, saturated_at, opened,
                   probes.credit.clamped, iteration, hosts_part, waiting_part,
                   probes.choice_summary())
    if total < 200:
        bench.error(f"only {total} soft iterations in the measured window")
    if abs(measured - share / 256) > tolerance:
        bench.error(f"background share of soft iterations {measured:.3f} over {total} "
                    f"iterations, programmed {share}/256 = {share / 256:.3f}, tolerance "
                    f"{tolerance:.3f}")
    if hosts_part < SCENE_PART or waiting_part < SCENE_PART:
        bench.error(f"scene not held: host work on both cores in {hosts_part:.3f} and a "
                    f"background job waiting in {waiting_part:.3f} of the samples, at least "
                    f"{SCENE_PART} each")
    bench.check_budgets(BACKGROUND_BUDGET)
    if share and not both:
        bench.error("no time with background contexts on both cores and a host job loaded "
                    "beside one while the credit was positive")
    if share and alternations < LEAST_ALTERNATIONS:
        bench.error(f"only {alternations} preemption points of a protected core with host and "
                    f"background work were judged, at least {LEAST_ALTERNATIONS}")

    # aging bound with both contexts' background jobs ahead as well
    slowest = max(lengths, default=probes.iteration_limit)
    worst = None
    waits = queue.waits(opened, end)
    for job, rise, dispatch, ahead in waits:
        bound = aging_bound(code, slowest, share, window, ahead, resident=2,
                            budget=BACKGROUND_BUDGET, shortest=1 if quick_hosts else HOST_BUDGET,
                            longest=HOST_BUDGET)
        if bound is None:
            continue
        waited = (dispatch if dispatch is not None else end) - rise
        if worst is None or waited > worst[0]:
            worst = (waited, job, ahead, bound)
        if waited > bound:
            bench.error(f"background job {job} waited {waited} cycles for the soft pool with "
                        f"{ahead} background jobs ahead of it, aging bound {bound}")
    if share and not waits:
        bench.error("no background job became soft-eligible after the masks opened")
    elif worst is not None:
        bench.log.info("%d background waits, longest %d cycles (job %d, %d ahead, bound %d); "
                       "iteration at most %d cycles", len(waits), *worst, slowest)
    await bench.finish()
