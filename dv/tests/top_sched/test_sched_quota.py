import cocotb

from kyl_model import block

import codes
from sched_env import SchedBench, Traffic

REFUSED = [0, 1, 2, 65, 66, 100, 127]
ACCEPTED = [3, 64, 17, 48]


@cocotb.test()
async def test_slot_quota_register(dut):
    """SLOT_QUOTA takes 3 to 64 and refuses every other value without a change."""
    bench = SchedBench(dut, seed=541, max_cycles=10_000)
    await bench.start()
    await bench.read(block.REG_SLOT_QUOTA)
    for value in ACCEPTED:
        await bench.write(block.REG_SLOT_QUOTA, value, expect="accepted")
        await bench.read(block.REG_SLOT_QUOTA)
        for refused in REFUSED:
            await bench.write(block.REG_SLOT_QUOTA, refused, expect="refused")
            await bench.read(block.REG_SLOT_QUOTA)
    await bench.read(block.REG_SLOT_STATUS)
    bench.assert_clean()


@cocotb.test()
async def test_slot_quota_field_bits(dut):
    """The range rule applies to bits 6:0 alone, and the bits above them are ignored."""
    bench = SchedBench(dut, seed=542, max_cycles=10_000)
    await bench.start()
    for value, outcome in ((0x83, "accepted"), (0x80, "refused"), (0xFFFFFFC0, "accepted"),
                           (0x1_0005, "accepted"), (0xFFFFFF82, "refused"),
                           (0x7F, "refused")):
        await bench.write(block.REG_SLOT_QUOTA, value, expect=outcome)
        await bench.read(block.REG_SLOT_QUOTA)
    bench.assert_clean()


def waiting_background(bench):
    return [job for job in bench.model.jobs.values()
            if not job.host and not job.steps and job.expected is None]


async def settle(bench, cycles=300):
    await bench.cycles(cycles)


def held_background(bench):
    return [packet for packet in bench.seq_model.held
            if not bench.model.jobs[packet.request["job"]].host]


@cocotb.test()
async def test_slot_quota_floor(dut):
    """Background jobs with their data held stop at the quota while host reads go on, a lower
    quota takes no slot back and holds new grants until the count falls below it, and a higher
    one lets exactly the difference in."""
    bench = SchedBench(dut, seed=543, max_cycles=60_000, cpl_ready=1.0, sreq_ready=1.0)
    await bench.start()
    profile = codes.get_profile("tiny")
    await bench.setup({0: profile})
    host_ids = list(range(0, 40))
    background_ids = list(range(40, 128))

    for quota in (3, 8, 20):
        await bench.write(block.REG_SLOT_QUOTA, quota)
        pages = []
        for job in background_ids[:quota + 12]:
            page = bench.new_page(profile)
            bench.hold(page)
            pages.append(page)
            bench.submit(job, page, job_class=bench.rng.choice([1, 2, 3]))
        await bench.wait_for(lambda: len(held_background(bench)) >= quota, 10_000,
                             f"{quota} background requests")
        await settle(bench)
        if len(held_background(bench)) != quota:
            bench.error(f"{len(held_background(bench))} background requests with quota {quota}")
        await bench.read(block.REG_SLOT_STATUS, expect=(64 - quota) | (quota << 16))

        # host reads use the slots that the quota keeps free
        first = len(bench.admitted)
        for job in host_ids:
            bench.submit(job, bench.new_page(profile, rber=0.002))
        await bench.wait_for(lambda: len(bench.admitted) - first >= len(host_ids) and
                             not any(j in bench.model.jobs for j in host_ids), 20_000,
                             "host jobs past the held background jobs")
        await bench.read(block.REG_SLOT_STATUS, expect=(64 - quota) | (quota << 16))

        # a lower quota: no slot taken back, no grant until the count is below it
        if quota > 3:
            lower = quota // 2
            await bench.write(block.REG_SLOT_QUOTA, lower)
            done = quota - lower
            releasing = [p.request for p in held_background(bench)][:done]
            bench.release_pages([(r["die"], r["page"]) for r in releasing])
            await bench.wait_for(lambda: not any(r["job"] in bench.model.jobs for r in releasing),
                                 10_000, "released background jobs to complete")
            await settle(bench)
            if len(held_background(bench)) != lower:
                bench.error(f"{len(held_background(bench))} background requests held after the "
                            f"quota fell from {quota} to {lower} and {done} finished")
            releasing = [p.request for p in held_background(bench)][:2]
            bench.release_pages([(r["die"], r["page"]) for r in releasing])
            await bench.wait_for(lambda: not any(r["job"] in bench.model.jobs for r in releasing),
                                 10_000, "two more background jobs to complete")
            await settle(bench)
            if len(held_background(bench)) != lower:
                bench.error(f"{len(held_background(bench))} background requests held with quota "
                            f"{lower} after two more finished; two new grants expected")
            await bench.read(block.REG_SLOT_STATUS, expect=(64 - lower) | (lower << 16))
            expected = min(quota, len(waiting_background(bench)) + lower)
            await bench.write(block.REG_SLOT_QUOTA, quota)
            await settle(bench)
            if len(held_background(bench)) != expected:
                bench.error(f"{len(held_background(bench))} background requests held after the "
                            f"quota rose back to {quota}, expected {expected}")

        bench.release_pages(pages)
        for page in pages:
            bench.page_faults.pop(page, None)
        await bench.drain()
    if bench.quota_checked < 60:
        bench.error(f"only {bench.quota_checked} background grants were judged against the quota")
    await bench.finish()


@cocotb.test()
async def test_slot_quota_under_traffic(dut):
    """Random quotas under mixed traffic with slow sequencers: SLOT_STATUS never shows more
    background slots than the quota allows, every background grant finds the count below the
    quota, and host jobs keep completing."""
    # Refills follow completions, so the jobs of the run, and its length, follow the block's
    # timing; the watchdog only ends a hang.
    bench = SchedBench(dut, seed=544, max_cycles=100_000, latency=(200, 600))
    await bench.start()
    profile = codes.get_profile("tiny")
    await bench.setup({0: profile})
    traffic = Traffic(bench)
    running = [True]

    def submit():
        traffic.submit(bench.new_page(profile, rber=bench.rng.choice([0.0, 0.002, 0.08])),
                       job_class=bench.rng.choice([0, 1, 1, 2, 3, 3]))

    def refill(job, record):
        if running[0]:
            submit()
    traffic.on_done.append(refill)
    for _ in range(110):
        submit()

    reads = 0
    for _ in range(16):
        before = await bench.read(block.REG_SLOT_STATUS, check=False)
        quota = bench.rng.choice([3, 4, 8, 16, 30, 48, 64])
        await bench.write(block.REG_SLOT_QUOTA, quota)
        bound = max(quota, (before >> 16 & 0x7F) + 2)
        lowest = None
        for _ in range(12):
            await bench.cycles(bench.rng.randint(20, 80))
            value = await bench.read(block.REG_SLOT_STATUS, check=False)
            reads += 1
            free, background = value & 0x7F, value >> 16 & 0x7F
            if background > bound or free + background > 64:
                bench.error(f"SLOT_STATUS {value:#x}: {background} background slots and {free} "
                            f"free with quota {quota} (bound {bound})")
            # the count only falls until it is below a lowered quota
            if background >= quota:
                if lowest is not None and background > lowest:
                    bench.error(f"background slots rose from {lowest} to {background} while at "
                                f"or above quota {quota}")
                lowest = background
    running[0] = False
    await bench.drain()
    hosts = sum(1 for job in bench.admitted if job.host)
    bench.log.info("%d SLOT_STATUS reads, %d background grants judged, %d host jobs", reads,
                   bench.quota_checked, hosts)
    await bench.finish()
