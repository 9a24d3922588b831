import os

import cocotb

from sched_soft_env import CLASS_HOST, LOADED, NUM_HARD, NUM_SOFT, RUNNING, SUSPENDED, Bench

TEST_LIMIT_NS = 2_000_000
RETRY, RELOCATE, SCAN = 1, 2, 3
HOST_ONLY = 0x1
ALL_CLASSES = 0xF


def set_soft_masks(bench, core0, core1):
    bench.masks[NUM_HARD] = core0
    bench.masks[NUM_HARD + 1] = core1


def running_on(bench, job, core):
    return any(c.job is job and c.state == RUNNING for c in bench.cores[core].ctx)


def expect(bench, condition, text):
    if not condition:
        bench.error(text)


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_host_placement_order(dut):
    """Idle core first, then beside an unprotected background job, then beside host work."""
    bench = Bench(dut)
    bench.soft_share = 0
    await bench.start()

    background = bench.submit(1, RETRY, iterations=200)
    await bench.run_until(lambda: running_on(bench, background, 0), 200, "background start")

    first = bench.submit(2, CLASS_HOST, iterations=50)
    await bench.run_until(lambda: first.placements, 100, "first host placement")
    expect(bench, bench.placement_of(first) == 1, "first host job not on the idle core 1")

    second = bench.submit(3, CLASS_HOST, iterations=50)
    await bench.run_until(lambda: second.placements, 100, "second host placement")
    expect(bench, bench.placement_of(second) == 0,
           "second host job not beside the unprotected background job")
    placed_at = second.placements[-1][0]
    await bench.run_until(lambda: second.started_at is not None, 400, "second host start")
    bound = bench.cores[0].iteration_length + bench.generator.load_length + 16
    expect(bench, second.started_at is not None and second.started_at - placed_at <= bound,
           f"second host job started {second.started_at} after its placement at {placed_at}")
    expect(bench, any(c.job is background and c.state == SUSPENDED for c in bench.cores[0].ctx),
           "the background job was not suspended")

    third = bench.submit(4, CLASS_HOST, iterations=5)
    await bench.run_until(lambda: third.placements, 100, "third host placement")
    expect(bench, bench.placement_of(third) == 1,
           "third host job not beside the host job of core 1")

    await bench.run_until(lambda: not bench.table.live(), 20000, "all jobs done")
    bench.finish()


async def protected_scenario(bench, share, beside_iterations=20):
    """Core 0 runs a protected background job beside a host job, core 1 host work only.

    The host job beside the background job is placed while the credit is still negative, so the
    host iterations of both cores bring it up until core 0 is protected.
    """
    bench.soft_share = share
    set_soft_masks(bench, ALL_CLASSES, HOST_ONLY)
    await bench.start()

    background = bench.submit(1, RETRY, iterations=2000)
    background.budget = 2000
    await bench.run_until(lambda: running_on(bench, background, 0), 200, "background start")
    bench.submit(2, SCAN, iterations=3)
    host = bench.submit(3, CLASS_HOST, iterations=2000)
    host.budget = 2000
    await bench.run_until(lambda: host.placements, 100, "first host placement")
    expect(bench, bench.placement_of(host) == 1, "first host job not on the idle core 1")
    beside = bench.submit(4, CLASS_HOST, iterations=beside_iterations)
    beside.budget = beside_iterations
    await bench.run_until(lambda: beside.placements, 100, "second host placement")
    expect(bench, bench.placement_of(beside) == 0,
           "second host job not beside the unprotected background job")
    await bench.run_until(lambda: bench.protected == {0}, 4000, "protection of core 0")
    await bench.run(1)
    expect(bench, int(bench.dut.u_soft.protect.value) == 1, "core 0 not protected in the design")
    return background, beside


async def core_iterations(bench, core, count, limit):
    """Classes of the next iterations of a core, True for host."""
    seen = []
    for _ in range(limit):
        if len(seen) >= count:
            break
        await bench.tick()
        if bench.cores[core].iteration_done:
            seen.append(bench.cores[core].iteration_host)
    return seen


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_protected_core_alternates(dut):
    """A host job beside the protected context gets its part of the core by the core credit."""
    bench = Bench(dut)
    background, beside = await protected_scenario(bench, share=120, beside_iterations=200)

    # target 240 of 256: one host iteration, then fifteen background ones, once the credit
    # built up while core 0 was unprotected has been spent
    await core_iterations(bench, 0, 17, 17 * 60)
    pattern = await core_iterations(bench, 0, 64, 64 * 60)
    hosts = sum(pattern)
    expect(bench, 3 <= hosts <= 5, f"{hosts} host iterations of 64 on the protected core")
    runs = "".join("h" if h else "b" for h in pattern).split("h")
    expect(bench, max(len(r) for r in runs) <= 16,
           f"the host job waited {max(len(r) for r in runs)} background iterations")

    set_soft_masks(bench, ALL_CLASSES, ALL_CLASSES)
    for job in (1, 3, 4):
        bench.table.abort(job, bench.cycle)
    await bench.run_until(lambda: not bench.table.live(), 100000, "all jobs done")
    bench.finish()


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_host_progress_at_half_share(dut):
    """At a share of 128 the host job beside the protected context still ends."""
    bench = Bench(dut)
    for core in bench.cores:
        core.iteration_length = 12
    background, second = await protected_scenario(bench, share=128, beside_iterations=12)
    started = bench.cycle
    # one host iteration in every 257 at most, and the background job of 400 iterations runs on
    limit = 13 * (256 + 2) * bench.cores[0].iteration_length
    await bench.run_until(lambda: second.outcome is not None, limit, "second host job done")
    expect(bench, second.outcome is not None and second.outcome[0] == "done",
           f"second host job {second.outcome} within {bench.cycle - started} cycles")

    set_soft_masks(bench, ALL_CLASSES, ALL_CLASSES)
    for job in (1, 3):
        bench.table.abort(job, bench.cycle)
    await bench.run_until(lambda: not bench.table.live(), 100000, "all jobs done")
    bench.finish()


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_two_protected_above_half(dut):
    """Above a share of 128 both cores are protected, and a swap across 128 follows at once."""
    bench = Bench(dut)
    bench.soft_share = 192
    await bench.start()

    first = bench.submit(1, RETRY, iterations=300)
    second = bench.submit(2, RELOCATE, iterations=300)
    await bench.run_until(lambda: running_on(bench, first, 0) and running_on(bench, second, 1),
                          300, "background on both cores")
    bench.submit(3, SCAN, iterations=300)
    for job in range(4, 8):
        bench.submit(job, CLASS_HOST, iterations=200)
    await bench.run_until(lambda: bench.protected == {0, 1}, 2000, "both cores protected")

    bench.soft_share = 64
    await bench.run_until(lambda: bench.protected == {0}, 8, "core 1 released at share 64")
    bench.soft_share = 255
    await bench.run_until(lambda: bench.protected == {0, 1}, 8, "both cores again at share 255")
    pattern = await core_iterations(bench, 1, 40, 40 * 60)
    expect(bench, sum(pattern) <= 2, f"{sum(pattern)} host iterations of 40 on core 1")

    bench.soft_share = 0
    for job in range(1, 4):
        bench.table.abort(job, bench.cycle)
    await bench.run_until(lambda: not bench.table.live(), 100000, "all jobs done")
    bench.finish()


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_protection_follows_masks(dut):
    """Above a share of 128 a mask that keeps one core to host work leaves one protected core
    with the target min(2 s, 255), and opening the core again protects both."""
    bench = Bench(dut)
    bench.soft_share = 192
    set_soft_masks(bench, HOST_ONLY, HOST_ONLY)
    await bench.start()

    # host work alone beside waiting background jobs fills the credit, which the core credits
    # then keep level once both cores alternate
    jobs = [bench.submit(job, CLASS_HOST, iterations=2000) for job in (4, 5)]
    jobs += [bench.submit(job, cls, iterations=2000)
             for job, cls in ((1, RETRY), (2, RELOCATE), (3, SCAN))]
    for job in jobs:
        job.budget = job.iterations
    limit = 256 * bench.credit_window
    await bench.run_until(lambda: bench.credit >= limit, 4000, "the credit at its upper limit")
    set_soft_masks(bench, ALL_CLASSES, ALL_CLASSES)
    await bench.run_until(lambda: bench.protected == {0, 1}, 400, "both cores protected")
    pattern = await core_iterations(bench, 0, 40, 40 * 60)
    expect(bench, 6 <= sum(pattern) <= 14,
           f"{sum(pattern)} host iterations of 40 on core 0 at a target of 192")

    # core 1 keeps its background job, which the mask does not strand
    set_soft_masks(bench, ALL_CLASSES, HOST_ONLY)
    await bench.run_until(lambda: bench.protected == {0}, 8, "core 1 released by its mask")
    await core_iterations(bench, 0, 4, 4 * 60)
    pattern = await core_iterations(bench, 0, 40, 40 * 60)
    expect(bench, sum(pattern) <= 2,
           f"{sum(pattern)} host iterations of 40 on core 0 at a target of 255")

    set_soft_masks(bench, ALL_CLASSES, ALL_CLASSES)
    await bench.run_until(lambda: bench.protected == {0, 1}, 8, "both cores again")

    # the protection moves to core 1 when core 0 stops being protectable
    set_soft_masks(bench, HOST_ONLY, ALL_CLASSES)
    await bench.run_until(lambda: bench.protected == {1}, 8, "core 0 released by its mask")
    set_soft_masks(bench, ALL_CLASSES, ALL_CLASSES)
    await bench.run_until(lambda: bench.protected == {0, 1}, 8, "both cores once more")

    bench.soft_share = 0
    for job in range(1, 6):
        bench.table.abort(job, bench.cycle)
    await bench.run_until(lambda: not bench.table.live(), 100000, "all jobs done")
    bench.finish()


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_host_beside_aborted_background(dut):
    """A protected core whose background context is sent away runs its host context."""
    bench = Bench(dut)
    background, second = await protected_scenario(bench, share=240, beside_iterations=200)
    await bench.run_until(
        lambda: any(c.job is second and c.state == SUSPENDED for c in bench.cores[0].ctx),
        400, "host suspended for the background turn")
    bench.table.abort(1, bench.cycle)
    aborted = bench.cycle
    await bench.run_until(lambda: running_on(bench, second, 0), 400, "host resumes")
    expect(bench, bench.cycle - aborted <= bench.cores[0].iteration_length + 8,
           f"host resumed {bench.cycle - aborted} cycles after the abort")

    set_soft_masks(bench, ALL_CLASSES, ALL_CLASSES)
    for job in (3, 4):
        bench.table.abort(job, bench.cycle)
    await bench.run_until(lambda: not bench.table.live(), 100000, "all jobs done")
    bench.finish()


async def credit_order(dut, share, cls=RELOCATE, weight=0, aging_shift=4):
    """Host and background work become placeable together; which one is placed first."""
    bench = Bench(dut)
    bench.soft_share = share
    bench.class_weight[cls] = weight
    bench.aging_shift = aging_shift
    bench.enabled[1] = False
    set_soft_masks(bench, HOST_ONLY, ALL_CLASSES)
    await bench.start()

    bench.submit(1, CLASS_HOST, iterations=60)
    bench.submit(2, CLASS_HOST, iterations=60)
    background = bench.submit(3, cls, iterations=5)
    await bench.run(100)
    host = bench.submit(4, CLASS_HOST, iterations=5)
    await bench.run(200)
    expect(bench, not host.placements and not background.placements,
           "a job was placed with no room for it")

    bench.enabled[1] = True
    await bench.run_until(lambda: host.placements and background.placements, 200,
                          "both placements")
    await bench.run_until(lambda: not bench.table.live(), 20000, "all jobs done")
    bench.finish()
    return background.placements[0][0] < host.placements[0][0]


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_background_first_with_credit(dut):
    """Positive credit places a waiting background job ahead of a waiting host job."""
    background_first = await credit_order(dut, share=255)
    assert background_first, "the host job was placed first with a positive credit"


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_host_first_without_credit(dut):
    """With no credit a waiting host job is placed ahead of a waiting background job."""
    background_first = await credit_order(dut, share=0)
    assert not background_first, "the background job was placed first with no credit"


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_background_first_when_aged(dut):
    """With no credit an aged background winner is placed ahead of a waiting host job; a weight
    term of 128 << 11 reaches the age limit at once."""
    background_first = await credit_order(dut, share=0, cls=SCAN, weight=128, aging_shift=11)
    assert background_first, "the host job was placed first ahead of an aged background job"


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_host_first_below_age_limit(dut):
    """With a weight term 1,024 cycles short of the age limit the host job still goes first."""
    background_first = await credit_order(dut, share=0, cls=SCAN, weight=255, aging_shift=10)
    assert not background_first, "the background job was placed first below the age limit"


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_stale_host_winner(dut):
    """A dropped host winner keeps background work off a core that may serve host work."""
    bench = Bench(dut)
    bench.soft_share = 0
    bench.enabled[1] = False
    await bench.start()

    bench.submit(1, CLASS_HOST, iterations=60)
    bench.submit(2, CLASS_HOST, iterations=60)
    await bench.run(40)
    first = bench.submit(3, CLASS_HOST, iterations=5, deadline=bench.cycle + 100)
    second = bench.submit(4, CLASS_HOST, iterations=5, deadline=bench.cycle + 200)
    background = bench.submit(5, SCAN, iterations=5)
    await bench.run(40)

    bench.enabled[1] = True
    await bench.run_until(lambda: second.placements, 100, "second host placement")
    expect(bench, [p[1] for p in first.placements + second.placements] == [1, 1],
           "the host jobs were not placed on core 1")
    expect(bench, not background.placements or
           background.placements[0][0] > second.placements[0][0],
           "the background job went ahead of a waiting host job")
    await bench.run_until(lambda: not bench.table.live(), 20000, "all jobs done")
    bench.finish()


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_credit_window(dut):
    """The credit saturates at 256 times the window and follows a smaller window at once."""
    bench = Bench(dut)
    bench.soft_share = 200
    bench.credit_window = 2
    set_soft_masks(bench, HOST_ONLY, HOST_ONLY)
    await bench.start()

    bench.submit(1, SCAN, iterations=3)
    bench.submit(2, CLASS_HOST, iterations=30)
    await bench.run_until(lambda: bench.credit == 512, 2000, "credit at 512")
    bench.credit_window = 1
    await bench.run(4)
    expect(bench, bench.credit == 256, f"credit {bench.credit} after the window shrank")
    bench.credit_window = 0
    await bench.run(4)
    expect(bench, bench.credit == 0, f"credit {bench.credit} with a window of 0")

    bench.credit_window = 16
    bench.soft_share = 16
    set_soft_masks(bench, ALL_CLASSES, ALL_CLASSES)
    await bench.run_until(lambda: not bench.table.live(), 20000, "all jobs done")
    expect(bench, bench.credit < 0, f"credit {bench.credit} after background iterations")
    bench.finish()


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_drain_keeps_host_context(dut):
    """A drain keeps the loading host job on its core and sends the background job away."""
    bench = Bench(dut)
    bench.soft_share = 0
    bench.enabled[1] = False
    bench.generator.load_length = 40
    await bench.start()

    background = bench.submit(1, RETRY, iterations=100)
    await bench.run_until(lambda: running_on(bench, background, 0), 200, "background start")
    host = bench.submit(2, CLASS_HOST, iterations=10)
    await bench.run_until(lambda: any(c.job is host for c in bench.cores[0].ctx), 200,
                          "host load")
    bench.enabled[0] = False
    bench.draining[0] = True
    await bench.run_until(lambda: not bench.draining[0], 5000, "end of the drain")
    expect(bench, host.outcome is not None and host.outcome[0] == "done",
           "the host job did not finish on the draining core")
    expect(bench, len(host.placements) == 1, "the host job was placed twice")
    expect(bench, background.state == "eligible", "the background job did not return")

    bench.enabled[1] = True
    await bench.run_until(lambda: background.state == "done", 20000, "background done")
    expect(bench, [p[1] for p in background.placements] == [0, 1],
           f"background placements {background.placements}")

    # a queued background launch on a draining core is cancelled
    bench.enabled[0] = True
    bench.enabled[1] = False
    bench.generator.stalled = True
    queued = bench.submit(3, SCAN, iterations=4)
    await bench.run_until(lambda: queued.placements, 100, "queued placement")
    await bench.run(10)
    bench.enabled[0] = False
    bench.draining[0] = True
    await bench.run_until(lambda: queued.state == "eligible", 100, "queued job returned")
    bench.generator.stalled = False
    bench.enabled[1] = True
    await bench.run_until(lambda: not bench.table.live(), 20000, "all jobs done")
    bench.finish()


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_abort_every_state(dut):
    """Aborted jobs leave queued, loading, loaded, running and suspended contexts."""
    bench = Bench(dut)
    bench.soft_share = 0
    await bench.start()

    # queued at the generator
    bench.generator.stalled = True
    queued = bench.submit(1, SCAN, iterations=5)
    await bench.run_until(lambda: queued.placements, 100, "queued placement")
    await bench.run(8)
    bench.table.abort(1, bench.cycle)
    await bench.run_until(lambda: queued.outcome is not None, 100, "queued abort")
    bench.generator.stalled = False

    # loading
    bench.generator.load_length = 60
    loading = bench.submit(2, RETRY, iterations=5)
    await bench.run_until(lambda: any(c.job is loading for c in bench.cores[0].ctx), 100,
                          "load start")
    bench.table.abort(2, bench.cycle)
    await bench.run_until(lambda: loading.outcome is not None, 100, "loading abort")
    bench.generator.load_length = 12

    # running, then suspended beside a host job, then loaded beside a running host job
    running = bench.submit(3, RETRY, iterations=100)
    await bench.run_until(lambda: running_on(bench, running, 0), 200, "running")
    bench.table.abort(3, bench.cycle)
    await bench.run_until(lambda: running.outcome is not None, 200, "running abort")

    bench.enabled[1] = False
    suspended = bench.submit(4, RETRY, iterations=100)
    await bench.run_until(lambda: running_on(bench, suspended, 0), 200, "running")
    host = bench.submit(5, CLASS_HOST, iterations=30)
    await bench.run_until(
        lambda: any(c.job is suspended and c.state == SUSPENDED for c in bench.cores[0].ctx),
        300, "suspension")
    bench.table.abort(4, bench.cycle)
    await bench.run_until(lambda: suspended.outcome is not None, 100, "suspended abort")

    loaded = bench.submit(6, CLASS_HOST, iterations=5)
    await bench.run_until(
        lambda: any(c.job is loaded and c.state == LOADED for c in bench.cores[0].ctx), 300,
        "loaded beside the host job")
    bench.table.abort(6, bench.cycle)
    await bench.run_until(lambda: loaded.outcome is not None, 100, "loaded abort")

    await bench.run_until(lambda: not bench.table.live(), 20000, "all jobs done")
    for job in (queued, loading, running, suspended, loaded):
        expect(bench, job.outcome[0] == "aborted", f"job {job.job} ended {job.outcome}")
    expect(bench, host.outcome[0] == "done", f"host job ended {host.outcome}")
    bench.finish()


@cocotb.test(timeout_time=20 * TEST_LIMIT_NS, timeout_unit="ns")
async def test_random_traffic(dut):
    """Mixed host and background traffic with aborts, drains, masks and credit changes."""
    seed = int(os.environ.get("SEED", "1"))
    bench = Bench(dut, seed)
    bench.eligible_lag = 2
    rng = bench.rng
    for core in bench.cores:
        core.iteration_length = 24
        core.unload_length = 4
    bench.generator.load_length = 10
    await bench.start()

    cycles = int(os.environ.get("KYL_SCHED_SOFT_CYCLES", "12000"))
    for _ in range(cycles):
        live = {j.job for j in bench.table.live()}
        if rng.random() < 0.03 and len(live) < 24:
            free = [n for n in range(128) if n not in live]
            cls = CLASS_HOST if rng.random() < 0.4 else rng.choice([RETRY, RELOCATE, SCAN])
            bench.submit(rng.choice(free), cls, iterations=rng.randint(1, 12),
                         deadline=bench.cycle + rng.randint(100, 5000))
        if rng.random() < 0.002 and live:
            bench.table.abort(rng.choice(sorted(live)), bench.cycle)
        if rng.random() < 0.001:
            core = rng.randrange(NUM_SOFT)
            if bench.enabled[core] and bench.enabled[1 - core]:
                bench.enabled[core] = False
                bench.draining[core] = True
        if rng.random() < 0.002:
            for core in range(NUM_SOFT):
                if not bench.enabled[core] and not bench.draining[core]:
                    bench.enabled[core] = True
        if rng.random() < 0.002:
            bench.soft_share = rng.choice([0, 16, 64, 128, 129, 192, 255])
            bench.credit_window = rng.choice([0, 1, 4, 16, 255])
        if rng.random() < 0.001:
            set_soft_masks(bench, rng.choice([HOST_ONLY, ALL_CLASSES, 0xE, 0x5]),
                           rng.choice([HOST_ONLY, ALL_CLASSES, 0xA]))
        await bench.tick()

    set_soft_masks(bench, ALL_CLASSES, ALL_CLASSES)
    await bench.run_until(lambda: not any(bench.draining), 5000, "drains ended")
    bench.enabled = [True] * NUM_SOFT
    await bench.run_until(lambda: not bench.table.live(), 40000, "all jobs done")
    hosts = sum(1 for d in bench.dispatches if d[4])
    dut._log.info(f"{len(bench.dispatches)} dispatches, {hosts} host, "
                  f"{len(bench.switches)} switch cycles")
    expect(bench, hosts > 20 and len(bench.dispatches) - hosts > 20, "too little traffic")
    bench.finish()


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_lowest_aged_core_first(dut):
    """With no credit the lowest core whose winner is aged takes the placement, ahead of a lower
    core whose winner is not aged and of a waiting host job; the host job then goes first."""
    bench = Bench(dut)
    bench.soft_share = 0
    bench.class_weight[SCAN] = 128
    bench.aging_shift = 11
    bench.enabled = [False, False]
    set_soft_masks(bench, 1 << RETRY, HOST_ONLY | (1 << SCAN))
    await bench.start()

    retry = bench.submit(1, RETRY, iterations=5)
    scan = bench.submit(2, SCAN, iterations=5)
    host = bench.submit(3, CLASS_HOST, iterations=5)
    await bench.run(100)
    expect(bench, not (retry.placements or scan.placements or host.placements),
           "a job was placed with every soft core disabled")

    bench.enabled = [True, True]
    await bench.run_until(lambda: retry.placements and scan.placements and host.placements, 200,
                          "all three placements")
    order = [job.job for job in sorted((retry, scan, host), key=lambda j: j.placements[0][0])]
    expect(bench, order == [2, 3, 1], f"placement order {order}, expected scan, host, retry")
    expect(bench, bench.placement_of(scan) == 1, "the aged scan job not on core 1")
    expect(bench, bench.placement_of(host) == 1, "the host job not on core 1")
    expect(bench, bench.placement_of(retry) == 0, "the retry job not on core 0")

    await bench.run_until(lambda: not bench.table.live(), 20000, "all jobs done")
    bench.finish()


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_drain_and_mask_in_one_cycle(dut):
    """A drain of core 0 and a mask that keeps core 1 to host work, in one cycle, leave no
    protectable core; opening core 1 again protects it alone, with the target min(2 s, 255)."""
    bench = Bench(dut)
    bench.soft_share = 192
    await bench.start()

    jobs = [bench.submit(1, RETRY, iterations=2000), bench.submit(2, RELOCATE, iterations=2000)]
    await bench.run_until(lambda: running_on(bench, jobs[0], 0) and running_on(bench, jobs[1], 1),
                          300, "background on both cores")
    jobs.append(bench.submit(3, SCAN, iterations=300))
    jobs += [bench.submit(job, CLASS_HOST, iterations=2000) for job in (4, 5)]
    for job in jobs:
        job.budget = job.iterations
    await bench.run_until(lambda: bench.protected == {0, 1}, 4000, "both cores protected")

    bench.enabled[0] = False
    bench.draining[0] = True
    set_soft_masks(bench, ALL_CLASSES, HOST_ONLY)
    # the drain ends the protection of core 0 at once, the mask reaches P a cycle later
    await bench.run(1)
    expect(bench, 0 not in bench.protected, "the draining core 0 kept its protection")
    await bench.run(1)
    expect(bench, bench.protected == set(),
           f"cores {sorted(bench.protected)} protected with no protectable core")
    await bench.run(2)
    expect(bench, int(dut.u_soft.protect.value) == 0, "a core protected in the design")

    set_soft_masks(bench, ALL_CLASSES, ALL_CLASSES)
    await bench.run_until(lambda: bench.protected == {1}, 8, "core 1 protected alone")
    await core_iterations(bench, 1, 4, 4 * 60)
    pattern = await core_iterations(bench, 1, 40, 40 * 60)
    expect(bench, sum(pattern) <= 2,
           f"{sum(pattern)} host iterations of 40 on core 1 at a target of 255")

    bench.soft_share = 0
    for job in range(1, 6):
        bench.table.abort(job, bench.cycle)
    await bench.run_until(lambda: not bench.table.live(), 100000, "all jobs done")
    bench.finish()
