import cocotb

from kyl_model import block

import codes
from sched_env import DRAIN_BIT, HARD_CORES, LONG, Drains, SchedBench, Traffic



def mixed_traffic(bench, profile, count):
    traffic = Traffic(bench)
    running = [True]

    def submit():
        rate = bench.rng.choice([LONG, LONG, LONG, 0.002, 0.0])
        traffic.submit(bench.page_at(profile, rate),
                       job_class=bench.rng.choice([0, 0, 1, 2, 3]))

    def refill(job, record):
        if running[0]:
            submit()
    traffic.on_done.append(refill)
    for _ in range(count):
        submit()
    return traffic, running


@cocotb.test()
async def test_core_drains(dut):
    """Twenty drains of busy hard cores, some of two cores at once and some cancelled: each
    core drains then goes offline within two decodes, raises DRAIN as it goes, takes no work
    while disabled, and no job is lost or completed twice."""
    bench = SchedBench(dut, seed=531, max_cycles=70_000, cpl_ready=1.0)
    await bench.start()
    profile = codes.get_profile("mid")
    await bench.setup({0: profile})
    await bench.write(block.REG_IRQ_ENABLE, DRAIN_BIT)
    traffic, running = mixed_traffic(bench, profile, 60)
    drains = Drains(bench, profile)
    await bench.cycles(800)

    plan = ["single"] * 12 + ["pair"] * 3 + ["cancel"] * 5
    bench.rng.shuffle(plan)
    for kind in plan:
        if kind == "pair":
            cores = bench.rng.sample(range(HARD_CORES), 2)
        else:
            cores = [bench.rng.randrange(HARD_CORES)]
        await drains.drain(cores, cancel=kind == "cancel")
        await bench.cycles(bench.rng.randint(50, 300))
    running[0] = False
    await bench.drain()

    bench.log.info("%d drains seen draining, offline after %s cycles", drains.seen_draining,
                   sorted(drains.durations))
    if drains.seen_draining < 15:
        bench.error(f"only {drains.seen_draining} of 20 drains found the core holding work")
    decodes = bench.decodes()
    bench.check_occupancy(decodes)
    bench.check_host_first(decodes)
    await bench.finish()


@cocotb.test()
async def test_core_enable_rules(dut):
    """CORE_ENABLE never leaves the hard pool empty, idle and soft cores go offline three cycles
    after the write with DRAIN, and one remaining hard core serves every class."""
    bench = SchedBench(dut, seed=532, max_cycles=40_000, cpl_ready=1.0)
    await bench.start()
    profile = codes.get_profile("tiny")
    await bench.setup({0: profile})
    await bench.write(block.REG_IRQ_ENABLE, DRAIN_BIT)
    drains = Drains(bench, profile)

    for value in (0x00, 0xC0, 0x40, 0x80, 0x100, 0xFFFFFF00):
        await bench.write(block.REG_CORE_ENABLE, value, expect="refused")
        await bench.read(block.REG_CORE_ENABLE)

    # idle cores, hard and soft, go offline at the next edge
    for cores in ([6], [7], [6, 7], [0], [3, 5], [1, 2, 3, 4, 5]):
        await drains.drain(cores)

    # down to one hard core: clearing it too is refused, in whatever form
    await drains.set_enable(0x01)
    await bench.write(block.REG_IRQ_STATUS, 0x7)
    for value in (0x00, 0xC0, 0x100):
        await bench.write(block.REG_CORE_ENABLE, value, expect="refused")
    await bench.read(block.REG_CORE_ENABLE)
    value, cycle = await drains.status()
    if value & 0xFFFF != 0x0001:
        bench.error(f"CORE_STATUS reads {value:#06x} with only core 0 enabled and drained")

    # the one core serves every class
    for job in range(40):
        bench.submit(job, bench.new_page(profile, rber=0.002), job_class=job % 4)
    await bench.drain()
    await bench.write(block.REG_CORE_ENABLE, 0x13F)
    await bench.read(block.REG_CORE_ENABLE)
    await drains.set_enable(0xFF)
    await bench.finish()
