import cocotb

from kyl_model import block

import codes
from drain_env import (CTX_LOADED, CTX_LOADING, CTX_RUNNING, CTX_SUSPENDED, FIRST_SOFT,
                       DrainBench, cores_of_job, find_context, set_enable, setup_pool, soft_page,
                       wait_context, wait_offline)

CORE0 = FIRST_SOFT
CORE1 = FIRST_SOFT + 1
ONLY_SOFT0 = 0xFF & ~(1 << CORE1)
ONLY_SOFT1 = 0xFF & ~(1 << CORE0)
HOST = 0
RELOCATION = 2


async def scene_bench(dut, seed):
    bench = DrainBench(dut, seed, max_cycles=120_000, cpl_ready=1.0)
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
    cycle = await set_enable(bench, ONLY_SOFT1)
    if not check(bench):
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
    """An idle soft core goes offline at once and raises DRAIN."""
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


@cocotb.test()
async def test_drain_loaded_host_beside_background(dut):
    """A host job loaded beside a running background job takes over at the next preemption
    point of the draining core and finishes there; the background job goes back."""
    bench = await scene_bench(dut, 615)
    background = bench.submit(5, soft_page(bench, soft_ok=False), job_class=RELOCATION)
    await wait_context(bench, background_running, 30_000, "the background job to run")
    subs = [background]
    found = False
    for job in (6, 7, 8, 9):
        subs.append(bench.submit(job, soft_page(bench), job_class=HOST))
        await wait_context(bench, lambda b: find_context(b, 0, job=job) or
                           not background_running(b), 30_000, f"host job {job} to be placed")
        await wait_context(bench, lambda b: find_context(b, 0, state=CTX_LOADED, job=job) or
                           find_context(b, 0, state=CTX_RUNNING, job=job) or
                           not background_running(b), 30_000, f"host job {job} to load")
        if find_context(bench, 0, state=CTX_LOADED, job=job) and background_running(bench):
            found = True
            break
        await bench.wait_subs(subs[-1:], 60_000)
        if not background_running(bench):
            break
    if not found:
        bench.error("no host job was seen loaded beside the running background job")
    else:
        cycle = await drain_soft0(bench, "loaded host beside running background",
                                  lambda b: find_context(b, 0, state=CTX_LOADED, job=job))
        kept_on(bench, job, cycle)
        moved_to_core1(bench, 5, cycle)
    await bench.wait_subs(subs, 80_000)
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


@cocotb.test()
async def test_drain_both_soft_cores(dut):
    """Both soft cores drained at once while host soft work waits: background jobs go back, no
    context loads while both drain, the host jobs wait and complete once the cores return."""
    bench = await scene_bench(dut, 618)
    await set_enable(bench, 0xFF)
    subs = [bench.submit(20, soft_page(bench, soft_ok=False), job_class=RELOCATION),
            bench.submit(21, soft_page(bench, soft_ok=False), job_class=3)]
    await wait_context(bench, lambda b: background_running(b) and
                       find_context(b, 1, state=CTX_RUNNING, host=False), 40_000,
                       "both soft cores to run background jobs")
    subs += [bench.submit(job, soft_page(bench), job_class=HOST) for job in range(22, 28)]
    await bench.wait_for(lambda: bench.eligible and any(
        bench.eligible >> j & 1 for j in range(22, 28)), 30_000, "host soft work to wait")
    await set_enable(bench, 0xFF & ~(1 << CORE0) & ~(1 << CORE1))
    await wait_offline(bench, [CORE0, CORE1], limit=60_000)
    await bench.read(block.REG_IRQ_STATUS)
    waiting = [j for j in range(20, 28) if j in bench.model.jobs and
               not bench.model.jobs[j].sub.get("completed")]
    if not waiting:
        bench.error("every job completed while both soft cores drained")
    await bench.cycles(500)
    await bench.read(block.REG_CORE_STATUS)
    await set_enable(bench, 0xFF)
    await bench.wait_subs(subs, 120_000)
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
