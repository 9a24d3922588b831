import cocotb

from kyl_model import block
from kyl_model.block import CLASS_HOST

import codes
from sched_env import (ALL_CLASSES, LONG, LONG_SWEEPS, PRIORITY_SLACK,
                       READ_REQUEST_LATENCY, SchedBench, Traffic, engine_cycles, sched_word0,
                       slowest_clean_decode)



async def reads_in(bench, jobs, limit=40_000):
    def done():
        return all(job.steps and job.steps[-1].read_in_cycle is not None
                   for job in jobs)
    await bench.wait_for(done, limit, "every read to arrive")


def check_slot_order(bench, jobs):
    """A background first read never takes a slot while a host first read, admitted well
    before, still waits for one."""
    hosts = sorted((job for job in jobs if job.host and job.steps),
                   key=lambda job: job.admit_cycle)
    violations = 0
    for job in jobs:
        if job.host or not job.steps or job.sub["start_step"] != 0:
            continue
        granted = job.steps[0].request_cycle - 2
        for host in hosts:
            if host.admit_cycle + READ_REQUEST_LATENCY >= granted:
                break
            if host.steps[0].request_cycle > job.steps[0].request_cycle:
                violations += 1
                if violations <= 5:
                    bench.error(f"background job {job.id} got its slot at about cycle {granted}, "
                                f"host job {host.id} admitted at {host.admit_cycle} got its "
                                f"request out only at {host.steps[0].request_cycle}")
                break
    return violations


@cocotb.test()
async def test_host_priority_release(dut):
    """Six hard cores freed at once before host and background jobs: every host job goes
    first, and with two cores kept for background work the host jobs stay off them."""
    bench = SchedBench(dut, seed=501, max_cycles=60_000, cpl_ready=1.0, sreq_ready=1.0)
    await bench.start()
    profile = codes.get_profile("mid")
    await bench.setup({0: profile})
    # the host jobs' pages take at least LONG_SWEEPS sweeps
    engine = engine_cycles(profile, failed=False, sweeps=LONG_SWEEPS - 1)
    hosts = list(range(0, 30))
    backgrounds = list(range(40, 64))

    for round_masks in (ALL_CLASSES, [0xF] * 4 + [0xE, 0xE, 0xF, 0xF]):
        await bench.stall()
        first = len(bench.admitted)
        for job in hosts:
            bench.submit(job, bench.long_page(profile))
        for job in backgrounds:
            bench.submit(job, bench.new_page(profile), job_class=bench.rng.choice([1, 2, 3]))
        await bench.wait_for(lambda: len(bench.admitted) - first == len(hosts + backgrounds),
                             5000, "admissions")
        await reads_in(bench, bench.admitted[first:])
        await bench.cycles(50)
        if any(job.completion is not None for job in bench.admitted[first:]):
            bench.error("a job completed while every class mask was clear")

        await bench.set_sched(masks=round_masks)
        opened = bench.apb_commit_cycles[-1] - 2
        await bench.drain()
        round_jobs = bench.admitted[first:]
        host_done = [job.complete_cycle for job in round_jobs if job.host]
        background_done = [job.complete_cycle for job in round_jobs if not job.host]

        if round_masks == ALL_CLASSES:
            # some core takes five host jobs, the last only after three decodes on it
            floor = opened + profile.beats + (-(-len(hosts) // 6) - 2) * engine + profile.beats
            if min(background_done) < floor:
                bench.error(f"a background job completed at cycle {min(background_done)}, before "
                            f"every host job could have left the queue (cycle {floor})")
        else:
            # host work fits only on cores 0 to 3, eight decodes in a row on one of them
            floor = opened + (-(-len(hosts) // 4)) * engine
            if max(host_done) < floor:
                bench.error(f"the last host job completed at cycle {max(host_done)}, too early "
                            f"for four cores (cycle {floor}): cores 4 and 5 took host work")
        decodes = bench.decodes(round_jobs)
        bench.check_host_first(decodes)
        bench.check_occupancy(decodes)
    await bench.finish()


@cocotb.test()
async def test_host_priority_bursts(dut):
    """Host bursts into a table full of long background decodes: no background dispatch and no
    background slot while a host job waits. Every page decodes in the hard pool, because soft
    work loosens the eligibility bound of every read beside it."""
    bench = SchedBench(dut, seed=502, max_cycles=80_000, cpl_ready=1.0, sreq_ready=1.0)
    await bench.start()
    profile = codes.get_profile("mid")
    await bench.setup({0: profile})
    await bench.write(block.REG_SLOT_QUOTA, 64)
    traffic = Traffic(bench)
    filling = [True]

    def background_page():
        return bench.page_at(profile, bench.rng.choice([LONG, LONG, LONG, 0.0]))

    def refill(job, record):
        if filling[0] and not job.host:
            traffic.submit(background_page(), job_class=bench.rng.choice([1, 2, 3]))
    traffic.on_done.append(refill)

    for _ in range(96):
        traffic.submit(background_page(), job_class=bench.rng.choice([1, 2, 3]))
    await bench.cycles(1500)

    host_latency = []
    for burst in range(7):
        size = bench.rng.randint(4, 16)
        for _ in range(size):
            if len(traffic.free) < 2:
                break
            traffic.submit(bench.page_at(profile, bench.rng.choice([LONG, 0.0])),
                           deadline=bench.rng.randrange(200, 20_000))
        await bench.cycles(bench.rng.randint(500, 1500))
    filling[0] = False
    await bench.drain()

    decodes = bench.decodes()
    bench.check_host_first(decodes, min_hosts=30, min_backgrounds=200)
    bench.check_occupancy(decodes)
    check_slot_order(bench, bench.admitted)

    # from its read to its completion a host job waits at most for what each core held when
    # its read came in and for the host jobs with earlier deadlines beside it, then decodes
    longest = profile.beats + engine_cycles(profile) + slowest_clean_decode(profile)
    hosts = [d for d in decodes if d.klass == CLASS_HOST]
    bounds = bench.eligible_bounds()
    for item in hosts:
        deadline = item.job.admit_cycle + item.job.sub["deadline"]
        ahead = sum(1 for other in hosts if other is not item
                    and other.read_in < item.complete and item.read_in < other.complete
                    and other.job.admit_cycle + other.job.sub["deadline"] <= deadline)
        eligible = bench.eligible_latest(item, bounds) - item.read_in
        bound = (3 + -(-ahead // 6)) * longest + eligible
        latency = item.complete - item.read_in
        host_latency.append(latency)
        if latency > bound:
            bench.error(f"host job {item.job.id} took {latency} cycles from its read to its "
                        f"completion with {ahead} earlier host deadlines beside it, bound {bound}")
    bench.log.info("%d host and %d background decodes, host read to completion mean %.1f max %d",
                   len(hosts), len(decodes) - len(hosts),
                   sum(host_latency) / max(1, len(host_latency)), max(host_latency, default=0))
    if len(hosts) < 40:
        bench.error(f"only {len(hosts)} single-step host decodes; the bursts did not land")
    await bench.finish()


async def aging_round(bench, traffic, profile, weights, shift, stream, scan_job):
    """A class 2 stream of this many jobs in the system and one class 3 job; returns the
    class 3 job and the stream jobs of the round."""
    await bench.set_sched(word0=sched_word0(weights=weights, aging_shift=shift))
    first = len(bench.admitted)
    running = [True]

    def refill(job, record):
        if running[0] and job.sub["job_class"] == 2:
            traffic.submit(bench.new_page(profile), job_class=2)
    traffic.on_done.append(refill)
    for _ in range(stream):
        traffic.submit(bench.new_page(profile), job_class=2)
    await bench.cycles(bench.rng.randint(600, 900))
    bench.submit(scan_job, bench.new_page(profile), job_class=3)
    await bench.wait_for(lambda: any(job.id == scan_job and job.completion is not None
                                     for job in bench.admitted[first:]), 20_000,
                         "the class 3 job to complete")
    await bench.cycles(600)
    running[0] = False
    traffic.on_done.remove(refill)
    await bench.drain()
    jobs = bench.admitted[first:]
    return next(job for job in jobs if job.id == scan_job), jobs


def check_aging(bench, scan, jobs, delta, one_core):
    decodes = bench.decodes(jobs)
    mine = next((d for d in decodes if d.job is scan), None)
    if mine is None:
        bench.error(f"class 3 job {scan.id} has no single-step decode to judge")
        return
    scan_eligible = mine.read_in
    scan_dispatch = mine.read_in + mine.wait
    slack = PRIORITY_SLACK
    starved = []
    for item in decodes:
        if item.klass != 2:
            continue
        dispatch = item.read_in + item.wait
        # a smaller key dispatched while the class 3 job waited
        if dispatch < scan_dispatch - slack and scan_eligible + slack < dispatch and \
                item.read_in > scan_eligible + delta + slack:
            bench.error(f"class 2 job {item.job.id}, eligible {item.read_in - scan_eligible} "
                        f"cycles after the class 3 job, went first with a smaller key "
                        f"(weight difference {delta})")
        # on one core nothing with a smaller key takes it, so a larger key never waits behind
        if one_core and dispatch > scan_dispatch + slack and \
                item.read_in + slack < scan_dispatch and \
                item.read_in < scan_eligible + delta - slack:
            starved.append(item.job.id)
    if starved:
        bench.error(f"class 3 job went ahead of class 2 jobs {starved} whose keys were larger")

    # stimulus: some class 2 job was eligible at every cycle of the class 3 wait
    covered = sorted((d.read_in, d.read_in + d.wait) for d in decodes if d.klass == 2)
    reach = scan_eligible
    for start, end in covered:
        if start > reach + slack:
            break
        reach = max(reach, end)
    if reach < scan_dispatch - slack:
        bench.error(f"no class 2 job was eligible {reach - scan_eligible} cycles after the class "
                    f"3 job became eligible, while it waited {mine.wait}; the stream did not "
                    f"compete")
    return mine


@cocotb.test()
async def test_background_aging_one_core(dut):
    """A class 3 job against a class 2 stream on one core: it goes exactly when its weight
    plus age is the largest, and within the bound of its key."""
    bench = SchedBench(dut, seed=503, max_cycles=90_000, cpl_ready=1.0)
    await bench.start()
    profile = codes.get_profile("mid")
    await bench.setup({0: profile})
    await bench.write(block.REG_CORE_ENABLE, 0xC1)
    traffic = Traffic(bench, ids=range(0, 100))
    stream = 12
    # (weights of classes 0 to 3, aging shift)
    cases = [((0, 0, 16, 0), 4), ((0, 0, 4, 1), 6), ((0, 0, 0, 0), 4), ((0, 0, 2, 10), 3),
             ((0, 0, 255, 250), 5)]
    for number, (weights, shift) in enumerate(cases):
        delta = (weights[2] << shift) - (weights[3] << shift)
        scan, jobs = await aging_round(bench, traffic, profile, weights, shift, stream,
                                       100 + number)
        mine = check_aging(bench, scan, jobs, delta, one_core=True)
        if mine is None:
            continue
        # the class 2 jobs ahead of it became eligible less than delta cycles after it, and
        # at most the whole stream and the two buffers of the core are ahead at that time
        bound = max(delta, 0) + (stream + 2) * slowest_clean_decode(profile)
        latency = mine.complete - mine.read_in
        bench.log.info("weights %s shift %d: class 3 waited %d cycles, read to completion %d, "
                       "bound %d", weights, shift, mine.wait, latency, bound)
        if mine.wait > bound:
            bench.error(f"class 3 job waited {mine.wait} cycles against a weight difference of "
                        f"{delta}, bound {bound}")
        eligible = bench.eligible_latest(mine) - mine.read_in
        if latency > bound + slowest_clean_decode(profile) + eligible:
            bench.error(f"class 3 job completed {latency} cycles after its read came in, bound "
                        f"{bound} plus its own decode")
    await bench.write(block.REG_CORE_ENABLE, 0xFF)
    await bench.finish()


@cocotb.test()
async def test_background_aging_six_cores(dut):
    """A class 3 job against a class 2 stream that keeps six cores busy with long decodes."""
    bench = SchedBench(dut, seed=504, max_cycles=60_000, cpl_ready=1.0)
    await bench.start()
    profile = codes.get_profile("mid")
    await bench.setup({0: profile})
    traffic = Traffic(bench, ids=range(0, 100))
    weights, shift = (0, 0, 64, 0), 4
    delta = weights[2] << shift
    await bench.set_sched(word0=sched_word0(weights=weights, aging_shift=shift))
    running = [True]
    stream = 24

    def refill(job, record):
        if running[0] and job.sub["job_class"] == 2:
            traffic.submit(bench.long_page(profile), job_class=2)
    traffic.on_done.append(refill)
    first = len(bench.admitted)
    for _ in range(stream):
        traffic.submit(bench.long_page(profile), job_class=2)
    await bench.cycles(1500)
    bench.submit(120, bench.new_page(profile), job_class=3)
    await bench.wait_for(lambda: any(job.id == 120 and job.completion is not None
                                     for job in bench.admitted[first:]), 20_000,
                         "the class 3 job to complete")
    running[0] = False
    await bench.drain()
    jobs = bench.admitted[first:]
    scan = next(job for job in jobs if job.id == 120)
    mine = check_aging(bench, scan, jobs, delta, one_core=False)
    if mine is not None:
        longest = profile.beats + engine_cycles(profile) + 64
        bound = delta + (-(-(stream + 12) // 6)) * longest
        latency = mine.complete - mine.read_in
        bench.log.info("class 3 waited %d cycles, read to completion %d, bound %d", mine.wait,
                       latency, bound)
        if mine.wait > bound:
            bench.error(f"class 3 job waited {mine.wait} cycles on six cores, bound {bound}")
        eligible = bench.eligible_latest(mine) - mine.read_in
        if latency > bound + slowest_clean_decode(profile) + eligible:
            bench.error(f"class 3 job completed {latency} cycles after its read came in, bound "
                        f"{bound} plus its own decode")
    await bench.finish()
