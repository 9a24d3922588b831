import cocotb
from cocotb.triggers import Lock

from kyl_model import block

import codes
from sched_env import (DRAIN_BIT, HARD_CORES, RETRY_OFFSETS, Drains, SchedBench, SwappedProfile,
                       Traffic, discriminating_page, retry_loop, shift_variant, swap_loop)

FAILING = 0.08


def served_masks(rng):
    while True:
        masks = [rng.choice([0xF, 0xF, 0x1, 0xE, 0x3, 0xC, rng.randrange(16)])
                 for _ in range(HARD_CORES)] + [0xF, 0xF]
        served = 0
        for mask in masks[:HARD_CORES]:
            served |= mask
        if served == 0xF:
            return masks


async def swaps_and_drains(dut, swaps, drain_count, max_cycles):
    """Profile swaps between code variants on profiles 0 and 1, retry and scheduling table
    swaps and core drains, all under mixed traffic."""
    bench = SchedBench(dut, seed=551, max_cycles=max_cycles, cpl_ready=0.9)
    await bench.start()
    base = codes.get_profile("tiny")
    static = codes.get_profile("mid")
    slots = [SwappedProfile(bench, 0, [shift_variant(base, k) for k in range(3)]),
             SwappedProfile(bench, 1, [shift_variant(base, k) for k in (3, 4, 5)])]
    await bench.write(block.REG_EPOCH, 0x5A)
    for slot in slots:
        await slot.load(Lock(), 0)
        slot.swaps = 0
    await bench.load_profile(2, static)
    await bench.load_retry(RETRY_OFFSETS[0])
    await bench.load_llr()
    await bench.write(block.REG_IRQ_ENABLE, DRAIN_BIT)

    traffic = Traffic(bench, ids=range(0, 112))
    pins = Traffic(bench, ids=range(112, 128))
    running = [True]

    def submit_one():
        kind = bench.rng.random()
        klass = bench.rng.choice([0, 0, 1, 2, 3])
        if kind < 0.25:
            traffic.submit(bench.new_page(static, rber=bench.rng.choice([0.0, 0.002, FAILING])),
                           profile=2, job_class=klass)
            return
        slot = slots[bench.rng.randrange(2)]
        if kind < 0.4:
            traffic.submit(bench.lazy_page(discriminating_page(bench, slot, failing_first=True)),
                           profile=slot.index, job_class=klass,
                           retry_list=bench.rng.choice([1, 2]))
        else:
            traffic.submit(bench.lazy_page(discriminating_page(bench, slot)),
                           profile=slot.index, job_class=klass)

    def refill(job, record):
        if running[0]:
            submit_one()
    traffic.on_done.append(refill)
    for _ in range(36):
        submit_one()

    lock = Lock()
    drains = Drains(bench, static)
    drained = [0]
    per_slot = swaps // len(slots)

    # drains spread over the swaps
    async def drain_loop():
        for number in range(drain_count):
            due = (number + 1) * swaps // (drain_count + 1)
            await bench.wait_for(lambda: sum(slot.swaps for slot in slots) >= due,
                                 max_cycles, f"{due} swaps before drain {number + 1}")
            await bench.cycles(bench.rng.randint(0, 300))
            cores = bench.rng.sample(range(HARD_CORES), bench.rng.choice([1, 1, 2]))
            await drains.drain(cores, cancel=bench.rng.random() < 0.2)
            drained[0] += 1

    async def sched_loop():
        while any(slot.swaps < per_slot for slot in slots):
            await bench.cycles(bench.rng.randint(800, 2000))
            async with lock:
                await bench.set_sched(masks=served_masks(bench.rng))
        async with lock:
            await bench.set_sched(masks=[0xF] * 8)

    tasks = [cocotb.start_soon(swap_loop(bench, lock, slot, per_slot, pins)) for slot in slots]
    tasks.append(cocotb.start_soon(retry_loop(bench, lock, max(4, swaps // 10), RETRY_OFFSETS)))
    tasks.append(cocotb.start_soon(drain_loop()))
    tasks.append(cocotb.start_soon(sched_loop()))
    for task in tasks:
        await task
    running[0] = False
    await bench.drain()

    swapped = [job for job in bench.admitted if job.sub["profile"] in (0, 1)]
    bad = [job.id for job in swapped if job.completion["status"] != block.STATUS_OK]
    done = sum(slot.swaps for slot in slots)
    bench.log.info("%d profile swaps, %d drains (%d seen draining), %d jobs, %d on swapped "
                   "profiles", done, drained[0], drains.seen_draining,
                   len(bench.admitted), len(swapped))
    if bad:
        bench.error(f"{len(bad)} jobs on swapped profiles did not complete ok: {bad[:10]}")
    if done < swaps or drained[0] < drain_count:
        bench.error(f"{done} profile swaps of {swaps} and {drained[0]} drains of {drain_count}")
    decodes = bench.decodes()
    bench.check_occupancy(decodes)
    bench.check_host_first(decodes)
    await bench.finish()


@cocotb.test()
async def test_acceptance_swaps_and_drains(dut):
    """Twenty profile swaps and four drains under mixed traffic: no job is lost, completed
    twice or decoded with banks other than those current at its admission."""
    await swaps_and_drains(dut, swaps=20, drain_count=4, max_cycles=150_000)
