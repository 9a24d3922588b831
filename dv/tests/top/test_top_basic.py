import cocotb

from kyl_model import block
from kyl_model.block import STATUS_OK, STATUS_REJECTED
from kyl_model.nand import Fault

import codes
from bench import Bench


@cocotb.test()
async def test_register_reset_values(dut):
    bench = Bench(dut, seed=101, max_cycles=20_000)
    await bench.start()

    for address in sorted(block.REGISTERS):
        await bench.read(address)

    # read-write registers hold what was written, within their fields
    patterns = [0xFFFFFFFF, 0xA5A5A5A5, 0x5A5A5A5A, 0]
    for address, (name, access, _, mask) in sorted(block.REGISTERS.items()):
        if access != "RW" or address in (block.REG_CTRL, block.REG_SLOT_QUOTA,
                                         block.REG_CORE_ENABLE, block.REG_RING_SIZE):
            continue
        for pattern in patterns:
            await bench.write(address, pattern)
            await bench.read(address)
    for value in (3, 64, 17, 48):
        await bench.write(block.REG_SLOT_QUOTA, value)
        await bench.read(block.REG_SLOT_QUOTA)
    for value in (2, 65536, 1024):
        await bench.write(block.REG_RING_SIZE, value)
        await bench.read(block.REG_RING_SIZE)

    # the time base runs once per cycle
    first = await bench.read(block.REG_TIME)
    start = bench.apb_log[-1]["cycle"]
    await bench.cycles(100)
    second = await bench.read(block.REG_TIME)
    elapsed = bench.apb_log[-1]["cycle"] - start
    if (second - first) & 0xFFFFFFFF != elapsed:
        bench.error(f"TIME advanced {second - first} over {elapsed} cycles")
    bench.assert_clean()


@cocotb.test()
async def test_smoke(dut):
    """One error-free production codeword from submission to completion."""
    bench = Bench(dut, seed=102, max_cycles=60_000)
    await bench.start()
    profile = codes.get_profile("production")
    await bench.setup({0: profile})
    page = bench.new_page(profile)
    bench.submit(1, page)
    await bench.finish()
    bench.expect_cover("data burst of 16 beats", "data burst ended at a 4 KB boundary")
    job = bench.completions[0][1]
    if job.completion["status"] != STATUS_OK:
        bench.error(f"smoke job ended with status {job.completion['status']}")
    bench.assert_clean()


@cocotb.test()
async def test_all_job_ids(dut):
    """Every id from 0 to 127 admitted at once, with light errors, under backpressure."""
    bench = Bench(dut, seed=103, max_cycles=200_000)
    await bench.start()
    profile = codes.get_profile("tiny")
    await bench.setup({0: profile})
    ids = list(range(128))
    bench.rng.shuffle(ids)
    for job in ids:
        bench.submit(job, bench.new_page(profile, rber=0.002),
                     job_class=bench.rng.choice([0, 0, 1, 2, 3]))
    await bench.finish()
    if len(bench.completions) != 128:
        bench.error(f"{len(bench.completions)} completions for 128 jobs")
    bench.assert_clean()


@cocotb.test()
async def test_rejected_and_duplicate(dut):
    bench = Bench(dut, seed=104, max_cycles=60_000)
    await bench.start()
    profile = codes.get_profile("tiny")

    # before any profile is valid every job is rejected
    bench.submit(5, bench.new_page(profile))
    await bench.drain()

    await bench.setup({0: profile}, retry={1: [3, 250, 7]})
    page = bench.new_page(profile)
    rejected = [
        dict(iter_budget=0), dict(iter_budget=31), dict(buf_addr=block.BEAT_BYTES * 1000 + 8),
        dict(start_step=17), dict(start_step=31), dict(start_step=4, retry_list=1),
        dict(start_step=1, retry_list=2), dict(profile=1), dict(profile=3),
    ]
    for number, fields in enumerate(rejected):
        bench.submit(10 + number, page, **fields)
    accepted = [dict(iter_budget=1), dict(iter_budget=30), dict(start_step=3, retry_list=1),
                dict(start_step=16)]
    for number, fields in enumerate(accepted):
        bench.submit(40 + number, page, **fields)
    await bench.drain()
    statuses = {job.id: job.completion["status"] for _, job in bench.completions}
    for number in range(len(rejected)):
        if statuses.get(10 + number) != STATUS_REJECTED:
            bench.error(f"job {10 + number} ({rejected[number]}) was not rejected")

    # a duplicate of a live id is dropped without a completion
    bench.seq_model.fault_for = lambda request: [Fault("hold")] if request["job"] == 60 else []
    bench.submit(60, page)
    await bench.wait_for(lambda: any(r["job"] == 60 for r in bench.seq_model.requests), 2000,
                         "the sense request of job 60")
    bench.submit(60, page, tag=0xDEAD)
    bench.submit(60, page, tag=0xBEEF)
    await bench.cycles(50)
    await bench.read(block.REG_ERR_STATUS)
    await bench.read(block.REG_ERR_JOB)
    await bench.write(block.REG_IRQ_ENABLE, 0x7)
    await bench.check_irq()
    bench.seq_model.release()
    await bench.drain()
    await bench.write(block.REG_ERR_STATUS, 1)
    await bench.write(block.REG_IRQ_STATUS, 0x7)
    await bench.check_irq()
    await bench.finish()


async def resubmit_on_sight(dut, seed, ring):
    bench = Bench(dut, seed=seed, max_cycles=400_000, cpl_ready=0.5)
    await bench.start()
    profile = codes.get_profile("tiny")
    await bench.setup({0: profile}, ring=ring, ring_size=256)
    rounds = {job: 0 for job in range(128)}

    def again(job, record):
        if rounds[job.id] < 2:
            rounds[job.id] += 1
            bench.submit(job.id, bench.new_page(profile), urgent=True)
    bench.on_completion.append(again)
    for job in range(128):
        bench.submit(job, bench.new_page(profile))
    await bench.finish()
    if len(bench.completions) != 3 * 128:
        bench.error(f"{len(bench.completions)} completions, expected {3 * 128}")
    bench.assert_clean()


@cocotb.test()
async def test_resubmit_on_completion(dut):
    """Each id submitted again on the cycle after its completion is seen on the port."""
    await resubmit_on_sight(dut, 105, ring=False)
