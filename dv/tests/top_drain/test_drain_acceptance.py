import cocotb
import numpy as np
from cocotb.triggers import Lock

from kyl_model import block, soft

import codes
from drain_env import (FIRST_SOFT, LLR_MAPS, SOFT_CORES, STEP_SOFT, DrainBench, bound_llr_map,
                       set_enable, soft_page, soft_sched, wait_offline)
from drift_groups import TRACK_ENABLE, DriftedGroups, TrackedReads, delivered_shift
from sched_env import (HARD_CORES, RETRY_OFFSETS, SwappedProfile, Traffic, discriminating_page,
                       retry_loop, shift_variant, swap_loop)
from track_env import UntimedTracking

FAILING = 0.08

# tracked jobs: drifted word lines of the static code in two groups, pages of the swapped codes
# in a third, whose data does not follow the shift
CELL_GROUPS = {17: -3, 18: 2}
PAGE_GROUP = 19
TRACKED = 0.4


def mixed_masks(rng):
    """Class masks that leave every class a hard core, host work both soft cores and background
    work at least one, so that one or two soft cores can be protected."""
    while True:
        masks = [rng.choice([0xF, 0xF, 0x1, 0xE, 0x3, 0xC, rng.randrange(16)])
                 for _ in range(HARD_CORES)]
        served = 0
        for mask in masks:
            served |= mask
        if served == 0xF:
            return masks + rng.choice([[0xF, 0xF], [0xF, 0xF], [0xF, 0x1], [0x1, 0xF]])


async def drain_cores(bench, cores, cancel):
    """Clear the enable bits of some cores and follow them to offline through CORE_STATUS and
    IRQ_STATUS, each read judged by the model, or set them again while they drain. True when
    the cores went offline."""
    enable = bench.model.regs[block.REG_CORE_ENABLE]
    mask = sum(1 << core for core in cores)
    await set_enable(bench, enable & ~mask)
    if cancel:
        await bench.cycles(bench.rng.randint(0, 40))
        await bench.read(block.REG_CORE_STATUS)
        await set_enable(bench, bench.model.regs[block.REG_CORE_ENABLE] | mask)
        await bench.read(block.REG_CORE_STATUS)
        return False
    offline = await wait_offline(bench, cores, limit=40_000)
    await bench.read(block.REG_IRQ_STATUS)
    await bench.write(block.REG_IRQ_STATUS, block.DRAIN_BIT)
    await set_enable(bench, bench.model.regs[block.REG_CORE_ENABLE] | mask)
    await bench.read(block.REG_CORE_STATUS)
    return offline is not None


def other_llr_result(bench, job, commits):
    """True when a one-sense soft decode of the job would have ended otherwise with the map of
    the other LLR bank, committed while the job was live."""
    if not any(job.admit_cycle < cycle for cycle in commits):
        return False
    own = bound_llr_map(bench, job)
    words = bench.model.tables[block.TABLE_LLR].words[1 - job.binding.llr_bank]
    other = soft.LlrMap.from_word(words.get(job.sub["llr_map"], 0))
    if other.one_sense == own.one_sense:
        return False
    page = bench.pages.get((job.sub["die"], job.sub["page"]))
    for step in job.steps:
        if step.soft is None or step.step == STEP_SOFT or step.request is None or page is None:
            continue
        result = bench.codec.soft_decode(job.profile, other.map_one(page.read(step.request)),
                                         job.sub["iter_budget"])
        if (result.success, result.iterations) != (step.soft.success, step.soft.iterations) or \
                not np.array_equal(result.x, step.soft.x):
            return True
    return False


class UntimedDrainBench(UntimedTracking, DrainBench):
    pass


def tracking_fields(bench, group, enable=True):
    return dict(track_group=group, track_en=int(enable),
                read_shift=delivered_shift(bench, group) & 0xFF)


async def acceptance(dut, swaps, drain_count, max_cycles, backpressure=False):
    """Profile, LLR-map, retry and scheduling swaps and drains of hard and soft cores under
    mixed traffic of the four classes with soft decodes, preemption and re-reads, and read-level
    tracking on part of the traffic."""
    # Without backpressure the completion port takes every record at once, so the tracking
    # checks know the cycle in which each sample entered the completion queue. With it they
    # check what that cycle does not decide.
    if backpressure:
        bench = UntimedDrainBench(dut, seed=661, max_cycles=max_cycles, cpl_ready=0.9,
                                  hard_latency=4000, lvl_ready=0.3)
    else:
        bench = DrainBench(dut, seed=661, max_cycles=max_cycles, cpl_ready=1.0,
                           hard_latency=4000, lvl_ready=0.3)
    await bench.start()
    bench.require_probes()
    base = codes.get_profile("tiny")
    static = codes.get_profile("mid")
    slots = [SwappedProfile(bench, 0, [shift_variant(base, k) for k in range(3)]),
             SwappedProfile(bench, 1, [shift_variant(base, k) for k in (3, 4, 5)])]
    await bench.write(block.REG_EPOCH, 0x6A)
    lock = Lock()
    for slot in slots:
        await slot.load(lock, 0)
        slot.swaps = 0
    await bench.load_profile(2, static)
    await bench.load_retry(RETRY_OFFSETS[0])
    await bench.load_llr(LLR_MAPS[0])
    await soft_sched(bench, share=64)
    await bench.write(block.REG_IRQ_ENABLE, block.DRAIN_BIT)

    groups = DriftedGroups(CELL_GROUPS, seed=661)
    await bench.write(block.REG_TRACK_WINDOW, 4)
    await bench.write(block.REG_TRACK_FRACTION, 4)
    await bench.write(block.REG_TRACK_CTRL, TRACK_ENABLE)
    await bench.levels_settled()
    reads = TrackedReads(bench, groups, strict=False)

    traffic = Traffic(bench, ids=range(0, 112))
    pins = Traffic(bench, ids=range(112, 128))
    running = [True]
    llr_commits = []
    llr_discriminated = [0]

    def note_llr_bank(job, record):
        if other_llr_result(bench, job, llr_commits):
            llr_discriminated[0] += 1
    bench.on_completion.append(note_llr_bank)

    def submit_one():
        kind = bench.rng.random()
        klass = bench.rng.choice([0, 0, 1, 2, 3])
        slot = slots[bench.rng.randrange(2)]
        track = bench.rng.random()
        fields = {}
        if track < TRACKED:
            fields = tracking_fields(bench, PAGE_GROUP)
        elif track < TRACKED + 0.1:
            fields = tracking_fields(bench, PAGE_GROUP, enable=False)
        if kind < 0.2:
            if track < TRACKED:
                group = bench.rng.choice(sorted(CELL_GROUPS))
                traffic.submit(bench.new_page(static, cells=groups.cells(group)), profile=2,
                               job_class=klass, **tracking_fields(bench, group))
            else:
                traffic.submit(bench.new_page(static, rber=bench.rng.choice([0.0, 0.002, FAILING])),
                               profile=2, job_class=klass, **fields)
        elif kind < 0.45:
            traffic.submit(soft_page(bench, soft_ok=bench.rng.random() < 0.85),
                           profile=slot.index, job_class=klass,
                           iter_budget=bench.rng.choice([4, 8, 12]), **fields)
        elif kind < 0.5:
            traffic.submit(soft_page(bench, soft_ok=bench.rng.random() < 0.5),
                           profile=slot.index, job_class=klass, start_step=STEP_SOFT,
                           iter_budget=bench.rng.choice([4, 8]), **fields)
        elif kind < 0.65:
            traffic.submit(bench.lazy_page(discriminating_page(bench, slot, failing_first=True)),
                           profile=slot.index, job_class=klass,
                           retry_list=bench.rng.choice([1, 2]), **fields)
        else:
            traffic.submit(bench.lazy_page(discriminating_page(bench, slot)),
                           profile=slot.index, job_class=klass, **fields)

    def refill(job, record):
        if running[0]:
            submit_one()
    traffic.on_done.append(refill)
    for _ in range(12):
        submit_one()

    per_slot = swaps // len(slots)
    drained = {"hard": 0, "soft": 0, "cancelled": 0}

    # every fifth drain is cancelled, and those come on top of the drains that go offline
    attempts = drain_count + drain_count // 4

    async def drain_loop():
        for number in range(attempts):
            due = (number + 1) * swaps // (attempts + 1)
            await bench.wait_for(lambda: sum(slot.swaps for slot in slots) >= due,
                                 max_cycles, f"{due} swaps before drain {number + 1}")
            await bench.cycles(bench.rng.randint(0, 300))
            if number % 2 == 0:
                kind = "soft"
                cores = [FIRST_SOFT + bench.rng.randrange(SOFT_CORES)]
                if number % 4 == 2:
                    cores = [FIRST_SOFT, FIRST_SOFT + 1]
            else:
                kind = "hard"
                cores = bench.rng.sample(range(HARD_CORES), bench.rng.choice([1, 2]))
            cancel = number % 5 == 4
            if await drain_cores(bench, cores, cancel):
                drained[kind] += 1
            elif cancel:
                drained["cancelled"] += 1

    async def llr_loop():
        number = 0
        while any(slot.swaps < per_slot for slot in slots):
            await bench.cycles(bench.rng.randint(600, 1500))
            table = bench.model.tables[block.TABLE_LLR]
            await bench.wait_bank_free(block.TABLE_LLR, 1 - table.current, limit=max_cycles)
            async with lock:
                number += 1
                await bench.load_llr(LLR_MAPS[number % 2])
                llr_commits.append(bench.apb_commit_cycles[-1])

    async def sched_loop():
        while any(slot.swaps < per_slot for slot in slots):
            await bench.cycles(bench.rng.randint(800, 2000))
            async with lock:
                await soft_sched(bench, share=bench.rng.choice([0, 64, 192]),
                                 masks=mixed_masks(bench.rng))
        async with lock:
            await soft_sched(bench, share=64, masks=[0xF] * 8)

    tasks = [cocotb.start_soon(swap_loop(bench, lock, slot, per_slot, pins)) for slot in slots]
    tasks.append(cocotb.start_soon(retry_loop(bench, lock, max(4, swaps // 10), RETRY_OFFSETS)))
    tasks.append(cocotb.start_soon(drain_loop()))
    tasks.append(cocotb.start_soon(llr_loop()))
    tasks.append(cocotb.start_soon(sched_loop()))
    for task in tasks:
        await task
    running[0] = False
    await bench.drain(limit=max_cycles)

    done = sum(slot.swaps for slot in slots)
    bench.log.info("%d profile swaps, drains %s, %d jobs, %d soft jobs, %d jobs whose soft decode "
                   "the other LLR bank would have changed", done, drained, len(bench.admitted),
                   len(bench.soft_jobs), llr_discriminated[0])
    bench.report()
    if done < swaps or drained["hard"] + drained["soft"] < drain_count or \
            not drained["hard"] or not drained["soft"]:
        bench.error(f"{done} profile swaps of {swaps} and drains {drained}, {drain_count} "
                    f"completed drains of hard and soft cores needed")
    if not bench.start_delays:
        bench.error("no escalated host job was seen to start, so the start bound was not checked")
    if not llr_discriminated[0]:
        bench.error("no job had a soft decode that the LLR bank committed during its life would "
                    "have changed, so the LLR binding was not checked")
    preempted = sum(1 for _, _, _, state, _, _ in bench.state_history if state == 4)
    if not preempted:
        bench.error("no background job was preempted")

    for line in reads.check_corrections(static.n):
        bench.log.info(line)
    moved = [group for group in CELL_GROUPS if len(reads.shifts_seen[group]) > 1]
    if len(moved) < len(CELL_GROUPS):
        bench.error(f"groups {sorted(set(CELL_GROUPS) - set(moved))} of drifted word lines "
                    f"never had a shift change delivered, so tracking under swaps and drains "
                    f"was not exercised")
    for group in sorted(CELL_GROUPS) + [PAGE_GROUP]:
        await bench.write(block.REG_TRACK_GROUP, group)
        await bench.read(block.REG_TRACK_SHIFT)
    await bench.finish()


@cocotb.test()
async def test_acceptance_drains_and_swaps(dut):
    """At least 20 bank swaps and 4 drains, soft cores included, under mixed soft traffic: no
    job lost, duplicated or decoded with banks other than its own, and the start bound on every
    escalated host job."""
    await acceptance(dut, swaps=20, drain_count=4, max_cycles=300_000)


@cocotb.test()
async def test_acceptance_completion_backpressure(dut):
    """The same run with the completion port holding records back: the tracking counts, each
    group's shifts and the level updates are still checked exactly."""
    await acceptance(dut, swaps=20, drain_count=4, max_cycles=300_000, backpressure=True)
