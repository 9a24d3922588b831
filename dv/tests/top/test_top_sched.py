import cocotb
from cocotb.triggers import RisingEdge

from kyl_model import block
from kyl_model.block import SCHED_WORD0_RESET, SCHED0, sched_word1

import codes
from bench import ELIGIBLE_SLACK, Bench

ALL_CLASSES = [0xF] * 8
# hard core 0 and both soft cores
ONE_HARD_CORE = 0xC1
NO_CLASSES = [0] * 8


def decode_floor(profile, failed):
    """Fewest cycles a hard core can spend on one decode of this profile."""
    sweeps = profile.sweep_limit if failed else 0
    return block.beats_of(profile.n) + profile.hard_words * (1 + sweeps)


async def stall_elections(bench):
    await bench.load_sched(SCHED_WORD0_RESET, sched_word1(NO_CLASSES))


async def reads_in(bench, jobs, limit=50_000):
    await bench.wait_for(lambda: not bench.sub_queue and bench.sub_driving is None, limit,
                         "the submissions to be taken")

    def arrived(job_id):
        job = bench.model.jobs.get(job_id)
        return job is None or (job.steps and job.steps[-1].read_in_cycle is not None)
    await bench.wait_for(lambda: all(arrived(j) for j in jobs), limit, "every read to arrive")


@cocotb.test()
async def test_host_priority(dut):
    """Many hard cores free at once with host and background jobs eligible: every host job is
    dispatched before any background job."""
    bench = Bench(dut, seed=401, max_cycles=200_000, cpl_ready=1.0)
    await bench.start()
    profile = codes.get_profile("tiny")
    await bench.setup({0: profile})
    await stall_elections(bench)

    background = list(range(64, 84))
    host = list(range(0, 30))
    for job in background:
        bench.submit(job, bench.new_page(profile, rber=0.002), job_class=bench.rng.choice([1, 2, 3]))
    for job in host:
        bench.submit(job, bench.new_page(profile, rber=0.002))
    await reads_in(bench, background + host)
    await bench.cycles(200)
    if bench.completions:
        bench.error(f"{len(bench.completions)} jobs completed with every class mask clear")
    bench.cover["hard cores freed at once with host and background jobs eligible"] += 1

    await bench.load_sched(SCHED_WORD0_RESET, sched_word1(ALL_CLASSES))
    await bench.drain()
    order = [job for _, job in bench.completions]
    first_background = next(i for i, job in enumerate(order) if job.id in background)
    if first_background < len(host) - 11:
        bench.error(f"a background job completed after only {first_background} of {len(host)} "
                    f"host jobs")

    # dispatch times from the wait accounting: read in, then waiting until a core takes it
    dispatched = {job.id: job.steps[-1].read_in_cycle + job.completion["wait_cycles"]
                  for job in order}
    last_host = max(dispatched[j] for j in host)
    first_bg = min(dispatched[j] for j in background)
    if first_bg < last_host - 2 * ELIGIBLE_SLACK:
        bench.error(f"a background job left the queue at about cycle {first_bg}, a host job "
                    f"still waited until about {last_host}")
    await bench.finish()


@cocotb.test()
async def test_deadline_order(dut):
    """With one hard core, host jobs leave in order of absolute deadline."""
    bench = Bench(dut, seed=402, max_cycles=200_000, cpl_ready=1.0, axi_pause=0.0)
    await bench.start()
    profile = codes.get_profile("tiny")
    await bench.setup({0: profile})
    await stall_elections(bench)
    await bench.write(block.REG_CORE_ENABLE, ONE_HARD_CORE)
    jobs = list(range(10))
    deadlines = bench.rng.sample(range(50_000, 90_000, 997), len(jobs))
    for job, deadline in zip(jobs, deadlines):
        bench.submit(job, bench.new_page(profile), deadline=deadline)
    await reads_in(bench, jobs)
    await bench.load_sched(SCHED_WORD0_RESET, sched_word1(ALL_CLASSES))
    opened = bench.apb_commit_cycles[-1]
    await bench.drain()
    absolute = {job.id: job.admit_cycle + job.sub["deadline"] for _, job in bench.completions}
    order = [job.id for _, job in bench.completions]
    for _, job in bench.completions:
        bench.log.info("job %d absolute deadline %d, read in at %d, waited %d, dispatched near %d",
                       job.id, absolute[job.id], job.steps[-1].read_in_cycle,
                       job.completion["wait_cycles"],
                       job.steps[-1].last_b_cycle - job.completion["exec_cycles"])
    bench.log.info("elections opened at cycle %d", opened)
    if order != sorted(jobs, key=lambda j: absolute[j]):
        bench.error(f"completion order {order}, deadline order "
                    f"{sorted(jobs, key=lambda j: absolute[j])}")
    await bench.write(block.REG_CORE_ENABLE, 0xFF)
    await bench.finish()


async def watch_soft_eligible(bench, first):
    """First cycle at which each job became eligible for a soft decode, that is the end of its
    failed hard decode in a build with the soft pool."""
    while True:
        await RisingEdge(bench.dut.clk)
        value = bench.dut.soft_eligible.value
        if not value.is_resolvable:
            continue
        bits = value.to_unsigned()
        for job in range(block.NUM_JOBS):
            if bits >> job & 1 and job not in first:
                first[job] = bench.cycle


@cocotb.test()
async def test_six_hard_cores_busy(dut):
    """Twelve long decodes finish in about two decode times on six cores, and take at least
    twelve on one. With the soft pool a failed hard decode ends when its job becomes eligible for
    the soft pool, so the span runs to that point."""
    bench = Bench(dut, seed=403, max_cycles=300_000, cpl_ready=1.0)
    await bench.start()
    profile = codes.get_profile("mid")
    await bench.setup({0: profile})
    floor = decode_floor(profile, failed=True)
    spans = {}
    for enable in (0xFF, ONE_HARD_CORE):
        await bench.write(block.REG_CORE_ENABLE, enable)
        await stall_elections(bench)
        start = len(bench.completions)
        jobs = list(range(12))
        for job in jobs:
            bench.submit(job, bench.new_page(profile, rber=0.08), iter_budget=1)
        await reads_in(bench, jobs)
        first = {}
        watcher = cocotb.start_soon(watch_soft_eligible(bench, first)) if bench.soft_cores \
            else None
        await bench.load_sched(SCHED_WORD0_RESET, sched_word1(ALL_CLASSES))
        opened = bench.apb_commit_cycles[-1]
        await bench.drain()
        if watcher is not None:
            watcher.cancel()
            if sorted(first) != jobs:
                bench.error(f"jobs {sorted(set(jobs) - set(first))} never became eligible for "
                            f"the soft pool")
            spans[enable] = max(first.values(), default=opened) - opened
        else:
            spans[enable] = bench.completions[-1][0] - opened
        if len(bench.completions) - start != 12:
            bench.error("not every long decode completed")
    if spans[0xFF] > 3 * floor + 300:
        bench.error(f"twelve decodes of at least {floor} cycles took {spans[0xFF]} cycles on six "
                    f"cores")
    else:
        bench.cover["six hard cores decoding at once"] += 1
    if spans[ONE_HARD_CORE] < 12 * floor:
        bench.error(f"twelve decodes of at least {floor} cycles took {spans[ONE_HARD_CORE]} "
                    f"cycles on one core")
    await bench.write(block.REG_CORE_ENABLE, 0xFF)
    await bench.finish()


@cocotb.test()
async def test_time_accounting(dut):
    """Wait and execution cycles against the testbench's own event times: lone jobs, a queue on
    one core, and re-reads with a long sense time that counts in neither."""
    bench = Bench(dut, seed=404, max_cycles=300_000, cpl_ready=1.0,
                  latency=lambda r: 20 if r["transfer_only"] else 1500)
    await bench.start()
    bench.strict_times = True
    profile = codes.get_profile("mid")
    await bench.setup({0: profile}, retry={0: [12, 24]})

    for job in range(4):
        bench.submit(job, bench.new_page(profile, rber=0.002))
        await bench.drain(settle=10)
    for _, job in bench.completions:
        if job.completion["wait_cycles"] > 32:
            bench.error(f"lone job {job.id} waited {job.completion['wait_cycles']} cycles")

    # a queue on one core: each job waits for the decodes ahead of it
    await bench.write(block.REG_CORE_ENABLE, ONE_HARD_CORE)
    await stall_elections(bench)
    start = len(bench.completions)
    for job in range(10, 18):
        bench.submit(job, bench.new_page(profile, rber=0.08), iter_budget=1)
    await reads_in(bench, range(10, 18))
    await bench.load_sched(SCHED_WORD0_RESET, sched_word1(ALL_CLASSES))
    await bench.drain()
    floor = decode_floor(profile, failed=True)
    queue = sorted((job.completion["wait_cycles"], job.id) for _, job in bench.completions[start:])
    for position, (wait, job_id) in enumerate(queue):
        if wait < (position - 1) * floor:
            bench.error(f"job {job_id}, number {position} in a one-core queue, waited {wait} "
                        f"cycles with {floor}-cycle decodes ahead of it")
    await bench.write(block.REG_CORE_ENABLE, 0xFF)

    # re-reads: the sense time is in neither count
    for job in range(20, 26):
        bench.submit(job, bench.new_page(profile, rber={0: 0.08, 12: 0.08, 24: 0.0}))
    await bench.drain()

    # bursts of reads arriving together on every core, the short ones two beats long
    for job in range(30, 94):
        bench.submit(job, bench.new_page(profile, rber=0.002))
    await bench.drain()
    short = codes.get_profile("tiny")
    await bench.load_profile(1, short)
    for job in range(128):
        bench.submit(job, bench.new_page(short), profile=1)
    await bench.finish()


@cocotb.test()
async def test_background_aging(dut):
    """A scan job of weight 0 overtakes a steady stream of heavier relocation jobs by age."""
    bench = Bench(dut, seed=405, max_cycles=300_000, cpl_ready=1.0)
    await bench.start()
    profile = codes.get_profile("mid")
    await bench.setup({0: profile})
    await bench.write(block.REG_CORE_ENABLE, ONE_HARD_CORE)
    shift = 4
    weight = 64
    word0 = SCHED0.pack(aging_shift=shift, credit_window=16, soft_share=64, weight2=weight)
    await bench.load_sched(word0, sched_word1(ALL_CLASSES))

    stream = list(range(30))
    for job in stream[:6]:
        bench.submit(job, bench.new_page(profile, rber=0.08), job_class=2, iter_budget=1)
    pending = list(stream[6:])

    def refill(job, record):
        if pending and job.sub["job_class"] == 2:
            bench.submit(pending.pop(0), bench.new_page(profile, rber=0.08), job_class=2,
                         iter_budget=1)
    bench.on_completion.append(refill)
    await bench.cycles(300)
    bench.submit(100, bench.new_page(profile, rber=0.002), job_class=3)
    await bench.drain()
    order = [job.id for _, job in bench.completions]
    scan = next(job for _, job in bench.completions if job.id == 100)
    floor = decode_floor(profile, failed=True)
    # the relocation jobs queued ahead of the scan job keep their head start
    bound = (weight << shift) + 8 * floor
    if scan.completion["wait_cycles"] > bound:
        bench.error(f"scan job waited {scan.completion['wait_cycles']} cycles, aging allows "
                    f"about {bound}")
    if order.index(100) > len(order) - 4:
        bench.error("the scan job completed only when the relocation stream ran out")
    else:
        bench.cover["scan job overtook heavier relocation jobs by age"] += 1
    await bench.write(block.REG_CORE_ENABLE, 0xFF)
    await bench.finish()
