import cocotb

import codes
from sched_env import HARD_CORES, LONG, SchedBench, Traffic, sched_word0



def random_masks(rng, missing=None):
    """Masks of the eight cores in which every class but the missing one has a hard core."""
    while True:
        masks = [rng.randrange(16) for _ in range(HARD_CORES)] + [0xF, 0xF]
        if missing is not None:
            masks = [mask & ~(1 << missing) if core < HARD_CORES else mask
                     for core, mask in enumerate(masks)]
        served = 0
        for mask in masks[:HARD_CORES]:
            served |= mask
        wanted = 0xF & ~(0 if missing is None else 1 << missing)
        if served & wanted == wanted:
            return masks


@cocotb.test()
async def test_mask_swaps(dut):
    """Class masks swapped by commit under mixed traffic, now and then with one class served
    by no hard core for a while: every job completes once, no core holds a job whose class its
    mask refused at dispatch, and host work keeps its priority on the cores that allow it."""
    bench = SchedBench(dut, seed=511, max_cycles=60_000, cpl_ready=1.0)
    await bench.start()
    profile = codes.get_profile("mid")
    await bench.setup({0: profile})
    traffic = Traffic(bench)
    running = [True]
    stranded = []

    def page():
        return bench.page_at(profile, bench.rng.choice([LONG, LONG, 0.002, 0.0]))

    def refill(job, record):
        if running[0]:
            traffic.submit(page(), job_class=bench.rng.choice([0, 1, 2, 3]))
    traffic.on_done.append(refill)
    for _ in range(48):
        traffic.submit(page(), job_class=bench.rng.choice([0, 1, 2, 3]))

    for swap in range(20):
        missing = bench.rng.randrange(4) if swap % 6 == 5 else None
        masks = random_masks(bench.rng, missing)
        word0 = None
        if swap % 4 == 0:
            word0 = sched_word0(weights=[bench.rng.randrange(256) for _ in range(4)],
                                aging_shift=bench.rng.randrange(16))
        await bench.set_sched(word0=word0, masks=masks)
        if missing is not None:
            stranded.append((bench.apb_commit_cycles[-1], missing))
        await bench.cycles(bench.rng.randint(250, 500))
    await bench.set_sched(masks=[0xF] * 8)
    running[0] = False
    await bench.drain()

    decodes = bench.decodes()
    held = bench.check_occupancy(decodes)
    bench.check_host_first(decodes)
    bench.log.info("%d decodes, %d judged for core occupancy, %d windows with a class unserved",
                   len(decodes), held, len(stranded))
    if held < 80:
        bench.error(f"only {held} decodes were long enough to judge core occupancy")
    await bench.finish()
