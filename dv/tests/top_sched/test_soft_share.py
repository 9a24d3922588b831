import os

import cocotb

import codes
from sched_env import ALL_CLASSES, Traffic, sched_word0
from pool_env import CTX_LOADED, CTX_RUNNING, SoftBench, busy_page, median
from aging import Queue, aging_bound

LONG = os.environ.get("KYL_LONG") == "1"

HOST_ONLY_SOFT = [0xF] * 6 + [0x1, 0x1]
HOST_LIVE = 8
BACKGROUND_LIVE = 4
HOST_BUDGET = 6
BACKGROUND_BUDGET = 30
# the aging bound needs a window that holds the credit of a host decode on each core
WINDOW = 8


async def share_run(dut, share, window, measure, seed, max_cycles):
    bench = SoftBench(dut, seed=seed, max_cycles=max_cycles, cpl_ready=1.0, sreq_ready=1.0,
                      latency=(0, 8), axis_pause=0.0, sub_gap=0.0)
    await bench.start()
    code = codes.get_profile("mid")
    await bench.setup({0: code}, epoch=0x21)
    probes = bench.probes
    probes.iteration_limit = 300
    queue = Queue(probes)
    word0 = sched_word0(soft_share=share, credit_window=window)
    await bench.set_sched(word0=word0, masks=HOST_ONLY_SOFT)

    pages = [busy_page(bench, code, die=die) for die in range(4)]
    hosts = Traffic(bench, ids=range(0, 40))
    background = Traffic(bench, ids=range(40, 128))
    running = [True]

    def submit_host(*_):
        if running[0]:
            hosts.submit(bench.rng.choice(pages), profile=0, job_class=0, start_step=16,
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
    await bench.wait_for(lambda: probes.credit.low >= limit, 60_000,
                         f"the credit to saturate at {limit}")
    saturated_at = bench.cycle
    await bench.set_sched(masks=ALL_CLASSES)
    opened = bench.apb_commit_cycles[-1]

    # both cores hold background work beside host work while the credit is high
    both = []

    def beside(core):
        states = probes.contexts[core]
        return any(c.state == CTX_RUNNING and not c.host for c in states) and \
            any(c.state in (CTX_LOADED, CTX_RUNNING) and c.host for c in states)

    async def watch_both():
        while running[0]:
            if beside(0) or beside(1):
                loaded = [any(c.state == CTX_LOADED and c.host for c in core)
                          for core in probes.contexts]
                hold = [any(c.holding and not c.host for c in core) for core in probes.contexts]
                if all(hold) and any(loaded) and probes.credit.low > 0:
                    both.append(bench.cycle)
            await bench.cycles(16)
    watcher = cocotb.start_soon(watch_both())

    settle = 5_000
    await bench.cycles(settle)
    start = bench.cycle
    await bench.cycles(measure)
    end = bench.cycle
    running[0] = False
    watcher.cancel()

    probes.dump(f"soft_share_{share}")
    host_iterations, background_iterations = probes.class_iterations(start, end)
    total = host_iterations + background_iterations
    measured = background_iterations / total if total else 0.0
    tolerance = 2 * window / max(total, 1) + 0.05
    lengths = probes.iteration_lengths()
    iteration = median(lengths, 120)
    bench.log.info("share %d/256 (%.3f), window %d: %d host and %d background iterations in "
                   "cycles %d to %d, background share %.3f, tolerance %.3f; credit saturated at "
                   "%d, masks opened at %d, clamped %d times; iteration %d cycles",
                   share, share / 256, window, host_iterations, background_iterations, start, end,
                   measured, tolerance, saturated_at, opened, probes.credit.clamped, iteration)
    if total < 200:
        bench.error(f"only {total} soft iterations in the measured window")
    if abs(measured - share / 256) > tolerance:
        bench.error(f"background share of soft iterations {measured:.3f} over {total} "
                    f"iterations, programmed {share}/256 = {share / 256:.3f}, tolerance "
                    f"{tolerance:.3f}")
    bench.check_budgets(BACKGROUND_BUDGET)
    if not both:
        bench.error("no time with background contexts on both cores and a host job loaded "
                    "beside one while the credit was positive")

    # aging bound with both contexts' background jobs ahead as well
    slowest = max(lengths, default=probes.iteration_limit)
    worst = None
    waits = queue.waits(opened, end)
    for job, rise, dispatch, ahead in waits:
        bound = aging_bound(code, slowest, share, window, ahead, resident=2,
                            budget=BACKGROUND_BUDGET, shortest=HOST_BUDGET, longest=HOST_BUDGET)
        waited = (dispatch if dispatch is not None else end) - rise
        if worst is None or waited > worst[0]:
            worst = (waited, job, ahead, bound)
        if waited > bound:
            bench.error(f"background job {job} waited {waited} cycles for the soft pool with "
                        f"{ahead} background jobs ahead of it, aging bound {bound}")
    if not waits:
        bench.error("no background job became soft-eligible after the masks opened")
    else:
        bench.log.info("%d background waits, longest %d cycles (job %d, %d ahead, bound %d); "
                       "iteration at most %d cycles", len(waits), *worst, slowest)
    await bench.finish()


@cocotb.test()
async def test_soft_share(dut):
    """With host and background work both keeping the soft pool busy, the background share of
    soft iterations follows the programmed share, no background job waits past the aging bound,
    and a saturated credit protects the background job of one core at most."""
    await share_run(dut, 128, window=WINDOW, measure=25_000, seed=633, max_cycles=140_000)


# a bench runs one per test, so each long run is a test of its own
if LONG:
    @cocotb.test()
    async def test_soft_share_64(dut):
        await share_run(dut, 64, window=WINDOW, measure=120_000, seed=631, max_cycles=400_000)

    @cocotb.test()
    async def test_soft_share_192(dut):
        await share_run(dut, 192, window=WINDOW, measure=120_000, seed=632, max_cycles=400_000)
