import cocotb

from kyl_model import block

import codes
from drain_env import (CTX_LOADED, CTX_LOADING, CTX_RUNNING, CTX_SUSPENDED,
                       FIRST_SOFT, SOFT_CORES, DrainBench, cores_of_job, find_context, set_enable,
                       setup_pool, soft_page, wait_context, wait_offline)

CORE0 = FIRST_SOFT
CORE1 = FIRST_SOFT + 1
ONLY_SOFT0 = 0xFF & ~(1 << CORE1)
ONLY_SOFT1 = 0xFF & ~(1 << CORE0)
HOST = 0
RELOCATION = 2

# cycles left before the next preemption point when the drain is written, well over an APB write
PREEMPTION_ROOM = 24

# host eligibility aimed this many cycles after a preemption point
AIM_AFTER_PREEMPTION = 8


async def scene_bench(dut, seed, **kwargs):
    bench = DrainBench(dut, seed, max_cycles=120_000, cpl_ready=1.0, **kwargs)
    await bench.start()
    bench.require_probes()
    profile = codes.get_profile("mid")
    await setup_pool(bench, {0: profile}, enable=ONLY_SOFT0)
    await wait_offline(bench, [CORE1])
    await bench.write(block.REG_IRQ_STATUS, block.DRAIN_BIT)
    return bench


def background_running(bench):
    return find_context(bench, 0, state=CTX_RUNNING, host=False)


async def drain_soft0(bench, scene, check):
    """Clear soft core 0 and enable soft core 1 in one write; check is the state the scene
    needs, judged on the probes of the cycle before the write completes."""
    bench.scene_check = check
    bench.scene_result = None
    cycle = await set_enable(bench, ONLY_SOFT1)
    if not bench.scene_result:
        bench.error(f"scene '{scene}' was gone when the drain began at cycle {cycle}")
    await wait_offline(bench, [CORE0])
    await bench.read(block.REG_IRQ_STATUS)
    return cycle


def kept_on(bench, job, cycle):
    cores = cores_of_job(bench, job, after=cycle)
    if cores - {0}:
        bench.error(f"host job {job}, on soft core 0 when it drained, moved to soft core 1")


def moved_to_core1(bench, job, cycle):
    if 1 not in cores_of_job(bench, job, after=cycle):
        bench.error(f"background job {job}, on soft core 0 when it drained, never ran on soft "
                    f"core 1")


@cocotb.test()
async def test_drain_idle_soft_core(dut):
    """An idle soft core goes offline three cycles after the write and raises DRAIN."""
    bench = await scene_bench(dut, 611)
    await drain_soft0(bench, "idle", lambda b: not any(v.holds() for v in b.contexts[0]))
    await bench.read(block.REG_CORE_STATUS)
    await set_enable(bench, 0xFF)
    await bench.read(block.REG_CORE_STATUS)
    await bench.finish()


@cocotb.test()
async def test_drain_loading_host(dut):
    """A host job loading into the draining core stays there and completes on it."""
    bench = await scene_bench(dut, 612)
    sub = bench.submit(1, soft_page(bench), job_class=HOST)
    await wait_context(bench, lambda b: find_context(b, 0, state=CTX_LOADING, host=True), 20_000,
                       "the host job to load into soft core 0")
    cycle = await drain_soft0(bench, "loading host",
                              lambda b: find_context(b, 0, host=True, job=1))
    await bench.wait_subs([sub])
    kept_on(bench, 1, cycle)
    await set_enable(bench, 0xFF)
    await bench.finish()


@cocotb.test()
async def test_drain_loading_background(dut):
    """A background job loading into the draining core is cancelled, goes back and completes
    once on the other core."""
    bench = await scene_bench(dut, 613)
    sub = bench.submit(2, soft_page(bench), job_class=RELOCATION)
    await wait_context(bench, lambda b: find_context(b, 0, state=CTX_LOADING, host=False),
                       20_000, "the background job to load into soft core 0")
    cycle = await drain_soft0(bench, "loading background",
                              lambda b: find_context(b, 0, state=CTX_LOADING, job=2))
    await bench.wait_subs([sub])
    moved_to_core1(bench, 2, cycle)
    await set_enable(bench, 0xFF)
    await bench.finish()


@cocotb.test()
async def test_drain_suspended_background(dut):
    """A suspended background job goes back and completes on the other core, while the host
    job that preempted it finishes on the draining core."""
    bench = await scene_bench(dut, 614)
    background = bench.submit(3, soft_page(bench, soft_ok=False), job_class=RELOCATION)
    await wait_context(bench, background_running, 30_000, "the background job to run")
    host = bench.submit(4, soft_page(bench), job_class=HOST)
    await wait_context(bench, lambda b: find_context(b, 0, state=CTX_SUSPENDED, job=3) and
                       find_context(b, 0, state=CTX_RUNNING, job=4), 30_000,
                       "the host job to preempt the background job")
    cycle = await drain_soft0(bench, "suspended background",
                              lambda b: find_context(b, 0, state=CTX_SUSPENDED, job=3))
    await bench.wait_subs([background, host], 60_000)
    kept_on(bench, 4, cycle)
    moved_to_core1(bench, 3, cycle)
    await set_enable(bench, 0xFF)
    await bench.finish()


def background_pulses(bench, job):
    return [cycle for cycle, held in bench.iteration_cycles[0] if held == job]


async def hold_host(bench, job):
    page = soft_page(bench)
    bench.hold(page)
    sub = bench.submit(job, page, job_class=HOST)
    await bench.wait_for(lambda: any(p.request["job"] == job for p in bench.seq_model.held),
                         5_000, f"host job {job} to request its data")
    return page, sub


@cocotb.test()
async def test_drain_loaded_host_beside_background(dut):
    """A host job loaded beside a running background job takes over at the next preemption
    point of the draining core and finishes there; the background job goes back."""
    bench = await scene_bench(dut, 615, sreq_ready=1.0, axis_pause=0.0, latency=(0, 4))
    background = 5
    subs = [bench.submit(background, soft_page(bench, soft_ok=False), job_class=RELOCATION,
                         iter_budget=30)]
    await wait_context(bench, background_running, 30_000, "the background job to run")
    await bench.wait_for(lambda: len(background_pulses(bench, background)) >= 3, 5_000,
                         "three iterations of the background job")
    pulses = background_pulses(bench, background)
    iteration = min(b - a for a, b in zip(pulses, pulses[1:]))

    # The host load ends before the next preemption point only when the host job becomes
    # eligible early in a background iteration, so its data is released at that phase.
    latency = None
    drained = None
    for job in (6, 7, 8, 9):
        page, sub = await hold_host(bench, job)
        subs.append(sub)
        seen = len(background_pulses(bench, background))
        await wait_context(bench, lambda b: len(background_pulses(b, background)) > seen and
                           background_running(b), 30_000,
                           "a preemption point of the background job")
        release = background_pulses(bench, background)[-1] + AIM_AFTER_PREEMPTION - \
            (latency or 0)
        while release < bench.cycle:
            release += iteration
        await bench.cycles(release - bench.cycle)
        bench.release_pages([page])
        await bench.wait_for(lambda: job in bench.eligible_since or
                             find_context(bench, 0, job=job), 20_000,
                             f"host job {job} to become soft-eligible")
        if job in bench.eligible_since:
            latency = bench.eligible_since[job][0] - release

        await wait_context(bench, lambda b: find_context(b, 0, state=CTX_LOADED, job=job) or
                           find_context(b, 0, state=CTX_RUNNING, job=job) or
                           not background_running(b), 30_000, f"host job {job} to load")
        room = background_pulses(bench, background)[-1] + iteration - bench.cycle
        bench.log.info("host job %d seen at cycle %d, %d cycles before the preemption point, "
                       "eligible %s cycles after its release", job, bench.cycle, room, latency)
        if find_context(bench, 0, state=CTX_LOADED, job=job) and background_running(bench) and \
                room >= PREEMPTION_ROOM:
            cycle = await drain_soft0(bench, "loaded host beside running background",
                                      lambda b: find_context(b, 0, state=CTX_LOADED, job=job) and
                                      find_context(b, 0, state=CTX_RUNNING, job=background))
            drained = (job, cycle)
            break
        await bench.wait_subs([sub], 60_000)
        if not background_running(bench):
            await wait_context(bench, background_running, 5_000, "the background job to resume")
    else:
        bench.error("no host job was seen loaded beside the running background job with "
                    f"{PREEMPTION_ROOM} cycles left before its preemption point")
    await bench.wait_subs(subs, 80_000)
    if drained is not None:
        kept_on(bench, *drained)
        moved_to_core1(bench, background, drained[1])
    await set_enable(bench, 0xFF)
    await bench.finish()


@cocotb.test()
async def test_drain_during_count_pass(dut):
    """A drain that meets a background job in the count pass after its last iteration: the job
    completes once, with the model's result."""
    bench = await scene_bench(dut, 616)
    budget = 3
    sub = bench.submit(10, soft_page(bench, soft_ok=False), job_class=RELOCATION,
                       iter_budget=budget)

    def in_count_pass(b):
        running = background_running(b)
        return running is not None and running[1].job == 10 and \
            b.iterations[0][10] >= budget
    await wait_context(bench, in_count_pass, 30_000, "the background job's count pass")
    await drain_soft0(bench, "count pass", in_count_pass)
    await bench.wait_subs([sub], 60_000)
    await set_enable(bench, 0xFF)
    await bench.finish()


@cocotb.test()
async def test_drain_cancelled(dut):
    """Setting the enable bit again while the core drains puts it back online at once; the
    background job on it completes once."""
    bench = await scene_bench(dut, 617)
    sub = bench.submit(11, soft_page(bench, soft_ok=False), job_class=RELOCATION)
    await wait_context(bench, background_running, 30_000, "the background job to run")
    cleared = await set_enable(bench, 0xFF & ~(1 << CORE0) & ~(1 << CORE1))
    status = await bench.read(block.REG_CORE_STATUS)
    if status is not None and not status >> (8 + CORE0) & 1:
        bench.error(f"soft core 0 holds a job but reads not draining after its drain began "
                    f"(CORE_STATUS {status:#06x})")
    restored = await set_enable(bench, ONLY_SOFT0)
    await bench.read(block.REG_CORE_STATUS)
    await bench.wait_subs([sub], 60_000)
    await bench.read(block.REG_CORE_STATUS)
    await bench.read(block.REG_IRQ_STATUS)
    bench.log.info("drain from cycle %d cancelled at cycle %d", cleared, restored)
    await set_enable(bench, 0xFF)
    await bench.finish()


def every_context_taken(bench):
    """Each soft core holds a host job beside its background job, so no context is free."""
    return all(find_context(bench, core, host=True) and find_context(bench, core, host=False)
               for core in range(SOFT_CORES))


@cocotb.test()
async def test_drain_both_soft_cores(dut):
    """Both soft cores drained at once while host soft work waits: background jobs go back, no
    context loads while both drain, the host jobs wait and complete once the cores return."""
    bench = await scene_bench(dut, 618)
    await set_enable(bench, 0xFF)
    backgrounds = (20, 21)
    subs = [bench.submit(20, soft_page(bench, soft_ok=False), job_class=RELOCATION,
                         iter_budget=30),
            bench.submit(21, soft_page(bench, soft_ok=False), job_class=3, iter_budget=30)]
    await wait_context(bench, lambda b: all(find_context(b, core, state=CTX_RUNNING, host=False)
                                            for core in range(SOFT_CORES)), 40_000,
                       "both soft cores to run background jobs")

    # Host decodes that run their whole budget fill the second context of each core, so the
    # host jobs after them find no free context and wait.
    subs += [bench.submit(job, soft_page(bench, soft_ok=False), job_class=HOST, iter_budget=16)
             for job in (22, 23)]
    await wait_context(bench, every_context_taken, 30_000,
                       "a host job beside the background job of each soft core")
    waiting = range(24, 28)
    subs += [bench.submit(job, soft_page(bench), job_class=HOST) for job in waiting]

    def host_waits(b):
        return every_context_taken(b) and any(b.eligible >> job & 1 for job in waiting)
    await wait_context(bench, host_waits, 30_000, "host soft work to wait with no free context")
    bench.scene_check = host_waits
    bench.scene_result = None
    drained = await set_enable(bench, 0xFF & ~(1 << CORE0) & ~(1 << CORE1))
    if not bench.scene_result:
        bench.error(f"scene 'both soft cores full while host soft work waits' was gone when the "
                    f"drain began at cycle {drained}")

    await wait_offline(bench, [CORE0, CORE1], limit=60_000)
    await bench.read(block.REG_IRQ_STATUS)
    for job in backgrounds:
        if bench.model.jobs.get(job) is None or bench.model.jobs[job].sub.get("completed"):
            bench.error(f"background job {job} completed while both soft cores drained")
    if all(bench.model.jobs.get(job) is None or bench.model.jobs[job].sub.get("completed")
           for job in waiting):
        bench.error("every waiting host job completed while both soft cores drained")
    await bench.cycles(500)
    await bench.read(block.REG_CORE_STATUS)
    restored = await set_enable(bench, 0xFF)
    loads = [(cycle, core, job) for cycle, core, _, state, job, _ in bench.state_history
             if drained < cycle <= restored and state == CTX_LOADING]
    if loads:
        bench.error(f"soft contexts began loading while both soft cores drained: {loads[:4]}")
    await bench.wait_subs(subs, 120_000)
    bench.report()
    await bench.finish()


@cocotb.test()
async def test_core_status_hard_drains(dut):
    """Drains of busy hard cores and of idle soft cores, with every CORE_STATUS and IRQ_STATUS
    read judged by the model's drain prediction."""
    bench = DrainBench(dut, 619, max_cycles=120_000, cpl_ready=1.0)
    await bench.start()
    profile = codes.get_profile("mid")
    await setup_pool(bench, {0: profile})
    subs = [bench.submit(job, bench.new_page(profile, rber=0.0), job_class=job % 4)
            for job in range(60)]
    await bench.cycles(300)
    plan = [[0], [3], [1, 2], [CORE0], [5], [CORE0, CORE1], [4, 0]]
    for number, cores in enumerate(plan):
        enable = bench.model.regs[block.REG_CORE_ENABLE]
        mask = sum(1 << core for core in cores)
        await set_enable(bench, enable & ~mask)
        await bench.read(block.REG_CORE_STATUS)
        if number % 3 == 2:
            await set_enable(bench, enable)
            await bench.read(block.REG_CORE_STATUS)
            continue
        await wait_offline(bench, cores)
        await bench.read(block.REG_IRQ_STATUS)
        await bench.write(block.REG_IRQ_STATUS, block.DRAIN_BIT)
        await bench.read(block.REG_IRQ_STATUS)
        await set_enable(bench, enable)
        await bench.read(block.REG_CORE_STATUS)
    await bench.wait_subs(subs, 60_000)
    await bench.finish()
