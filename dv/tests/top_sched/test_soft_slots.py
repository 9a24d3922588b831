import cocotb

from kyl_model import block

import codes
from sched_env import Traffic
from pool_env import SoftBench


def requests_of(bench, job, since=0):
    return [r for r in bench.seq_model.requests if r["job"] == job and r["cycle"] >= since]


@cocotb.test()
async def test_gathering_held_by_quota(dut):
    """With a background quota of 4, three background jobs holding slots and a fourth at the
    soft attempt, the gathering request stops at its first slot while host reads go on getting
    slots and completing; once the held jobs finish it gathers its other two slots and
    completes."""
    bench = SoftBench(dut, seed=651, max_cycles=80_000, cpl_ready=1.0, sreq_ready=1.0,
                      latency=(0, 8))
    await bench.start()
    code = codes.get_profile("tiny")
    await bench.setup({0: code}, epoch=0x51)
    await bench.write(block.REG_SLOT_QUOTA, 4)
    traffic = Traffic(bench)

    held = []
    holders = []
    for _ in range(3):
        page = bench.new_page(code, rber=0.002)
        bench.hold(page)
        held.append(page)
        holders.append(traffic.submit(page, profile=0, job_class=2))
    await bench.wait_for(lambda: len(bench.seq_model.held) == 3, 5_000,
                         "three background reads held")

    gathering = traffic.submit(bench.new_page(code), profile=0, job_class=1, start_step=16,
                               iter_budget=4)
    await bench.wait_for(lambda: len(requests_of(bench, gathering)) >= 1, 5_000,
                         f"the first sensing of job {gathering}")
    await bench.cycles(200)
    if len(requests_of(bench, gathering)) != 1:
        bench.error(f"job {gathering} took {len(requests_of(bench, gathering))} slots with "
                    f"three background slots held and a quota of 4")

    hosts_from = bench.cycle
    hosts = [traffic.submit(bench.new_page(code, rber=0.001), profile=0, job_class=0)
             for _ in range(12)]
    await bench.wait_for(lambda: not set(hosts) & traffic.live, 20_000,
                         "host jobs to complete while the gathering request waits")
    if len(requests_of(bench, gathering)) != 1:
        bench.error(f"job {gathering} gathered past the quota while host reads ran")
    host_requests = [r for r in bench.seq_model.requests
                     if r["job"] in hosts and r["cycle"] >= hosts_from]
    bench.log.info("%d host requests granted while job %d held one slot of three",
                   len(host_requests), gathering)
    if len(host_requests) != len(hosts):
        bench.error(f"{len(host_requests)} sense requests for {len(hosts)} host jobs while the "
                    f"gathering request waited")

    bench.release_pages(held)
    await bench.wait_job(gathering, 20_000, f"job {gathering} to gather and complete")
    got = requests_of(bench, gathering)
    if [r["sense_idx"] for r in got] != [0, 1, 2]:
        bench.error(f"job {gathering} requested sense indices {[r['sense_idx'] for r in got]}")
    await bench.finish()


@cocotb.test()
async def test_gathering_under_host_reads(dut):
    """Under host reads that keep every slot in use, a deep-retry job and then a host job at the
    soft attempt each gather three slots and complete within a bound, and host reads go on
    after each has gathered."""
    bench = SoftBench(dut, seed=652, max_cycles=120_000, cpl_ready=1.0, sreq_ready=0.9,
                      latency=(20, 120))
    await bench.start()
    code = codes.get_profile("tiny")
    await bench.setup({0: code}, epoch=0x52)
    traffic = Traffic(bench, ids=range(0, 120))
    special = Traffic(bench, ids=range(120, 128))
    running = [True]

    def submit_host(*_):
        if running[0]:
            traffic.submit(bench.new_page(code, rber=bench.rng.choice([0.0, 0.001])), profile=0,
                           job_class=0)
    traffic.on_done.append(submit_host)
    for _ in range(110):
        submit_host()

    full = []

    async def watch_slots():
        while running[0]:
            held = sum(1 for job in bench.model.jobs.values() if job.slot is not None)
            if held >= block.NUM_SLOTS - 2:
                full.append(bench.cycle)
            await bench.cycles(8)
    watcher = cocotb.start_soon(watch_slots())
    await bench.wait_for(lambda: len(full) > 10, 20_000, "host reads to fill the slots")

    bound = 6_000
    for klass in (1, 0):
        admitted = bench.cycle
        job = special.submit(bench.new_page(code), profile=0, job_class=klass, start_step=16,
                             iter_budget=4)
        await bench.wait_for(lambda: len(requests_of(bench, job)) == 3, bound,
                             f"class {klass} job {job} to gather three slots")
        third = requests_of(bench, job)[-1]["cycle"]
        await bench.wait_job(job, bound)
        bench.log.info("class %d job %d gathered its slots %d cycles after admission; slots "
                       "full at %d samples", klass, job, third - admitted, len(full))
        await bench.cycles(500)
        later = [r for r in bench.seq_model.requests if r["cycle"] > third and r["job"] < 120]
        if not later:
            bench.error(f"no host read was granted after job {job} gathered its slots")
    running[0] = False
    watcher.cancel()
    await bench.finish()
