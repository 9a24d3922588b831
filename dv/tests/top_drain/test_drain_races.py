import collections

import cocotb
import numpy as np
from cocotb.triggers import Lock

from kyl_model import block

import codes
from drain_env import (CTX_FREE, CTX_LOADING, CTX_RUNNING, CTX_SUSPENDED, CTX_UNLOADING,
                       FIRST_SOFT, STEP_SOFT,
                       DrainBench, cores_of_job, find_context, set_enable, setup_pool, soft_page,
                       soft_sched, wait_context, wait_offline)
from sched_env import ALL_CLASSES, SwappedProfile, shift_variant
from test_drain_aborts import hold_where

CORE0 = FIRST_SOFT
CORE1 = FIRST_SOFT + 1
ONLY_SOFT0 = 0xFF & ~(1 << CORE1)
ONLY_SOFT1 = 0xFF & ~(1 << CORE0)


@cocotb.test()
async def test_drain_in_dispatch_cycle(dut):
    """Soft core 0 drained in the cycles around the dispatch of a background job, so that the
    drain meets the dispatch, the launch in the queue or the first column: every job completes
    once, and soft core 0 takes no work once it reads offline. A first job measures the time
    from soft eligibility to the first column, and the drains are placed before it."""
    bench = DrainBench(dut, 651, max_cycles=150_000, cpl_ready=1.0)
    await bench.start()
    bench.require_probes()
    profile = codes.get_profile("tiny")
    await setup_pool(bench, {0: profile}, enable=ONLY_SOFT0)
    await wait_offline(bench, [CORE1])

    subs = [bench.submit(0, soft_page(bench), job_class=1)]
    await bench.wait_for(lambda: bench.eligible & 1, 20_000, "job 0 to become soft-eligible")
    eligible_at = bench.cycle
    await wait_context(bench, lambda b: find_context(b, 0, job=0), 20_000, "job 0 to load")
    latency = bench.cycle - eligible_at
    await bench.wait_subs(subs)
    bench.log.info("soft-eligible to the first column: %d cycles", latency)

    # an enable write takes effect about three cycles after it starts
    met = collections.Counter()
    for job, lead in enumerate([10, 8, 6, 5, 4, 3, 2, 0], start=1):
        subs.append(bench.submit(job, soft_page(bench), job_class=1 + job % 3))
        await bench.wait_for(lambda: bench.eligible >> job & 1, 20_000,
                             f"job {job} to become soft-eligible")
        await bench.cycles(max(0, latency - 3 - lead))
        cycle = await set_enable(bench, ONLY_SOFT1)
        await wait_offline(bench, [CORE0])
        await bench.read(block.REG_IRQ_STATUS)
        await bench.write(block.REG_IRQ_STATUS, block.DRAIN_BIT)
        await bench.wait_subs(subs[-1:], 30_000)
        cores = cores_of_job(bench, job, after=cycle - 1)
        met["loaded into the draining core" if 0 in cores else "kept off the draining core"] += 1
        if 0 in cores_of_job(bench, job, after=cycle + 600):
            bench.error(f"job {job} was on drained soft core 0 long after the drain")
        await set_enable(bench, ONLY_SOFT0)
        await wait_offline(bench, [CORE1])
        await bench.write(block.REG_IRQ_STATUS, block.DRAIN_BIT)
    bench.log.info("drains around the dispatch: %s", dict(met))
    if not met["loaded into the draining core"]:
        bench.error("no drain met a launch already dispatched to the draining core")
    await set_enable(bench, 0xFF)
    await bench.finish()


@cocotb.test()
async def test_drain_at_end_of_load(dut):
    """Soft core 0 drained 0 to 15 cycles after a background load into it begins, so the stop
    meets a column on offer and the last column: each job is handed back once and completes
    once on soft core 1."""
    bench = DrainBench(dut, 655, max_cycles=150_000, cpl_ready=1.0)
    await bench.start()
    bench.require_probes()
    profile = codes.get_profile("tiny")
    await setup_pool(bench, {0: profile}, enable=ONLY_SOFT0)
    await wait_offline(bench, [CORE1])
    subs = []
    for job, delay in enumerate(range(0, 16, 3)):
        subs.append(bench.submit(job, soft_page(bench), job_class=1 + job % 3))
        await wait_context(bench, lambda b: find_context(b, 0, state=CTX_LOADING, job=job),
                           20_000, f"job {job} to load into soft core 0")
        await bench.cycles(delay)
        await set_enable(bench, ONLY_SOFT1)
        await wait_offline(bench, [CORE0])
        await bench.write(block.REG_IRQ_STATUS, block.DRAIN_BIT)
        await bench.wait_subs(subs[-1:], 30_000)
        await set_enable(bench, ONLY_SOFT0)
        await wait_offline(bench, [CORE1])
        await bench.write(block.REG_IRQ_STATUS, block.DRAIN_BIT)
    await set_enable(bench, 0xFF)
    await bench.finish()


def noisy_codeword(bench, rate):
    """A page maker: a random codeword of the bound code read with this error rate."""
    def make(job):
        profile = job.profile
        user = bench.nprng.integers(0, 256, profile.user_bytes, dtype=np.uint8).tobytes()
        meta = bench.nprng.integers(0, 256, profile.meta_bytes, dtype=np.uint8).tobytes()
        x = codes.encode(profile, user, meta)
        return x, codes.flip_at_rate(x, rate, bench.nprng), user, meta
    return make


@cocotb.test()
async def test_host_load_cancels_background_load(dut):
    """A host soft attempt becomes eligible while the generator streams a background soft
    attempt of the production profile: the background load is cancelled, the job goes back
    and completes once, and the host job starts within the bound."""
    bench = DrainBench(dut, 652, max_cycles=200_000, cpl_ready=1.0)
    await bench.start()
    bench.require_probes()
    await setup_pool(bench, {0: codes.get_profile("production"), 1: codes.get_profile("mid")})
    hosts = set()
    hold_where(bench, lambda r: r["job"] in hosts)
    subs = []
    for round_number in range(3):
        background, host = 2 * round_number, 2 * round_number + 1
        hosts.add(host)
        subs.append(bench.submit(host, bench.lazy_page(noisy_codeword(bench, 0.01)), profile=1,
                                 job_class=0, start_step=STEP_SOFT))
        await bench.wait_for(lambda: sum(p.request["job"] == host
                                         for p in bench.seq_model.held) == 3, 20_000,
                             f"the sensings of host job {host}")
        subs.append(bench.submit(background, bench.lazy_page(noisy_codeword(bench, 0.004)),
                                 profile=0, job_class=1 + round_number, start_step=STEP_SOFT))
        await wait_context(bench, lambda b: find_context(b, 0, state=CTX_LOADING, job=background)
                           or find_context(b, 1, state=CTX_LOADING, job=background), 40_000,
                           f"background job {background} to load")
        await bench.cycles(bench.rng.randint(0, 30))
        hosts.discard(host)
        bench.seq_model.release(lambda packet: packet.request["job"] == host)
        await bench.wait_subs(subs[-2:], 80_000)

    cancelled = []
    last = {}
    for cycle, core, ctx, state, job, host in bench.state_history:
        previous = last.get((core, ctx))
        if previous is not None and previous[0] == CTX_LOADING and state == CTX_FREE and \
                not previous[2]:
            cancelled.append((cycle, previous[1]))
        last[(core, ctx)] = (state, job, host)
    bench.log.info("background loads cancelled: %s", cancelled)
    bench.cover["background load cancelled"] += len(cancelled)
    bench.expect_cover("background load cancelled")
    bench.report()
    await bench.finish()


@cocotb.test()
async def test_preempted_job_stays_on_its_core(dut):
    """A preempted background job is not taken by the other soft core, which allows background
    work and is free; a mask commit that forbids background work on its core while it is
    suspended does not strand it."""
    bench = DrainBench(dut, 653, max_cycles=150_000, cpl_ready=1.0)
    await bench.start()
    bench.require_probes()
    profile = codes.get_profile("mid")
    await setup_pool(bench, {0: profile})
    masks = list(ALL_CLASSES)
    masks[CORE1] = 0xE
    await soft_sched(bench, masks=masks)
    background = bench.submit(1, soft_page(bench, soft_ok=False), job_class=2)
    await wait_context(bench, lambda b: find_context(b, 0, state=CTX_RUNNING, job=1) or
                       find_context(b, 1, state=CTX_RUNNING, job=1), 40_000,
                       "the background job to run")
    core = 0 if find_context(bench, 0, job=1) else 1
    if core != 0:
        bench.error("the background job went to soft core 1 with both cores idle")
    host = bench.submit(2, soft_page(bench, soft_ok=False), job_class=0)
    await wait_context(bench, lambda b: find_context(b, core, state=CTX_SUSPENDED, job=1), 40_000,
                       "the host job to preempt the background job")
    suspended_at = bench.cycle
    home = find_context(bench, core, job=1)
    masks[CORE0 + core] = 0x1
    await soft_sched(bench, masks=masks)
    await bench.wait_subs([background, host], 100_000)

    # from its suspension to the end of that decode the job stays in its context
    resumed = False
    home_ctx = home[0] if home else None
    for cycle, where, ctx, state, job, _ in bench.state_history:
        if cycle <= suspended_at:
            continue
        if (where, ctx) == (core, home_ctx) and state == CTX_FREE:
            break
        if job != 1:
            continue
        if where != core:
            bench.error(f"the suspended background job was taken by soft core {where} at cycle "
                        f"{cycle}")
            break
        if state == CTX_RUNNING:
            resumed = True
        elif state == CTX_UNLOADING:
            bench.error(f"the suspended background job was handed back at cycle {cycle}")
            break
        elif resumed and state != CTX_RUNNING:
            break
    if not resumed:
        bench.error("the suspended background job never resumed on its core")
    await soft_sched(bench, masks=ALL_CLASSES)
    await bench.finish()


@cocotb.test()
async def test_commit_back_during_soft_decode(dut):
    """A job of profile 0 bank A decodes on a soft core and another on a hard core; firmware
    writes bank B, commits it and commits bank A again before the decodes end. Both complete
    with the results of bank A."""
    bench = DrainBench(dut, 654, max_cycles=150_000, cpl_ready=1.0)
    await bench.start()
    bench.require_probes()
    base = codes.get_profile("mid")
    slot = SwappedProfile(bench, 0, [shift_variant(base, 0), shift_variant(base, 2)])
    await setup_pool(bench, {})
    lock = Lock()
    await slot.load(lock, 0)
    first_bank = slot.current
    soft_sub = bench.submit(1, soft_page(bench, soft_ok=True, rber=0.025, min_iterations=10,
                                         tries=200), job_class=3, iter_budget=30)
    hard_subs = [bench.submit(job, bench.new_page(slot.variants[0], rber=0.01), job_class=2)
                 for job in range(2, 8)]
    await wait_context(bench, lambda b: find_context(b, 0, state=CTX_RUNNING, job=1) or
                       find_context(b, 1, state=CTX_RUNNING, job=1), 40_000,
                       "the soft decode to run")
    await slot.load(lock, 1)
    await bench.write(block.REG_COMMIT, 0)
    if slot.current != first_bank:
        bench.error("the second commit did not return to the first bank")
    running = bench.context_of(1)
    if running is None or running[2].state == CTX_FREE:
        bench.error("the soft decode ended before the second commit")
    await bench.wait_subs([soft_sub] + hard_subs, 60_000)
    await bench.finish()
