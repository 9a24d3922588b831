import cocotb

from kyl_model import block
from kyl_model.block import Value

import codes
import core_watch
from bench import Bench

RETRY = {0: [], 1: [10, 20, 30], 2: list(range(1, 16)), 3: [200, 128]}


@cocotb.test()
async def test_recovery_ladder(dut):
    """Re-reads at the offsets of each retry list, miscorrections, the last step and the start
    steps; with soft cores every failed read also goes through a one-sense soft decode, and the
    ladder ends with the soft attempt."""
    bench = Bench(dut, seed=701, max_cycles=300_000)
    await bench.start()
    watches = core_watch.watch_all(bench)
    profile = codes.get_profile("mid")
    await bench.setup({0: profile}, retry=RETRY)
    bad = 0x0BADC0DE

    cases = [
        (dict(retry_list=1), dict(rber=0.0)),
        (dict(retry_list=1), dict(rber={0: 0.08, 10: 0.0})),
        (dict(retry_list=1), dict(rber=0.08)),
        (dict(retry_list=0), dict(rber=0.08)),
        (dict(retry_list=3), dict(rber={0: 0.08, 200: 0.08, 128: 0.001})),
        (dict(retry_list=1, start_step=2), dict(rber={20: 0.0, "default": 0.08})),
        (dict(retry_list=1, start_step=3), dict(rber=0.08)),
        (dict(retry_list=1, start_step=16), dict(rber=0.0)),
        (dict(retry_list=2), dict(rber={15: 0.0, "default": 0.08})),
        (dict(retry_list=2, start_step=15), dict(rber=0.08)),
    ]
    for job, (fields, page) in enumerate(cases):
        bench.submit(job, bench.new_page(profile, **page), **fields)

    # zero syndrome with a bad CRC: a miscorrection, then the ladder goes on
    miscorrect = bench.new_page(profile, payload_crc=bad)
    bench.pages[miscorrect].reads[(10, 0)] = bench.pages[miscorrect].x
    good = codes.encode(profile, bench.pages[miscorrect].user, bench.pages[miscorrect].meta)
    bench.pages[miscorrect].reads[(20, 0)] = good
    bench.submit(20, miscorrect, retry_list=1)
    always_bad = bench.new_page(profile, payload_crc=bad)
    bench.submit(21, always_bad, retry_list=1)
    await bench.drain()

    # with soft cores every zero-syndrome read with a bad CRC is miscorrected twice, hard and soft,
    # and job 21 miscorrects once more in the soft attempt
    by_id = {job.id: job.completion for _, job in bench.completions}
    soft = bool(bench.soft_cores)
    if by_id[20]["miscorrections"] != (4 if soft else 2) or by_id[20]["status"] != block.STATUS_OK:
        bench.error(f"job 20: {by_id[20]}")
    if by_id[21]["miscorrections"] != (9 if soft else 4) or \
            by_id[21]["status"] != block.STATUS_UNCORRECTABLE:
        bench.error(f"job 21: {by_id[21]}")
    requests = [r for r in bench.seq_model.requests if r["job"] == 8]
    offsets = [0] + RETRY[2] + ([0, 0, 0] if soft and by_id[8]["final_step"] == 16 else [])
    if [r["offset_idx"] for r in requests] != offsets:
        bench.error(f"job 8 read at offsets {[r['offset_idx'] for r in requests]}")
    senses = sorted(r["sense_idx"] for r in bench.seq_model.requests if r["job"] == 7)
    if senses != ([0, 1, 2] if soft else []):
        bench.error(f"job 7, started at the soft attempt, sensed {senses}")
    core_watch.report_all(watches)
    await bench.finish()


@cocotb.test()
async def test_interrupts(dut):
    """Completion coalescing by count and by timer, the drain interrupt, and the irq level."""
    bench = Bench(dut, seed=702, max_cycles=200_000, cpl_ready=1.0)
    await bench.start()
    profile = codes.get_profile("tiny")
    await bench.setup({0: profile})
    await bench.write(block.REG_IRQ_STATUS, 0x7)
    await bench.write(block.REG_IRQ_ENABLE, 0x7)
    await bench.check_irq()

    await bench.write(block.REG_IRQ_COAL_COUNT, 4)
    for job in range(3):
        bench.submit(job, bench.new_page(profile))
    await bench.drain(settle=50)
    await bench.check_irq()
    bench.submit(3, bench.new_page(profile))
    await bench.drain(settle=50)
    await bench.check_irq()
    await bench.write(block.REG_IRQ_STATUS, 0x1)
    await bench.check_irq()

    # count 0 acts as 1
    await bench.write(block.REG_IRQ_COAL_COUNT, 0)
    bench.submit(4, bench.new_page(profile))
    await bench.drain(settle=50)
    await bench.check_irq()
    await bench.write(block.REG_IRQ_STATUS, 0x1)

    # the timer sets CPL that many cycles after the first uncounted completion
    timer = 600
    await bench.write(block.REG_IRQ_COAL_COUNT, 100)
    await bench.write(block.REG_IRQ_COAL_TIMER, timer)
    await bench.wait_subs([bench.submit(5, bench.new_page(profile))], 5000)
    await bench.cycles(timer // 3)
    await bench.read(block.REG_IRQ_STATUS, expect=0)
    await bench.cycles(timer)
    await bench.read(block.REG_IRQ_STATUS, expect=1)
    bench.model.regs[block.REG_IRQ_STATUS] |= 1
    await bench.check_irq()
    await bench.write(block.REG_IRQ_STATUS, 0x1)
    await bench.write(block.REG_IRQ_COAL_TIMER, 0)
    await bench.write(block.REG_IRQ_COAL_COUNT, 1)

    # a drained core goes offline and raises DRAIN; setting the bit again brings it back
    await bench.write(block.REG_CORE_ENABLE, 0xFF & ~(1 << 3))
    await bench.cycles(200)
    await bench.read(block.REG_CORE_STATUS)
    await bench.read(block.REG_IRQ_STATUS, expect=Value(4))
    bench.model.regs[block.REG_IRQ_STATUS] |= 4
    await bench.check_irq()
    await bench.write(block.REG_IRQ_STATUS, 0x4)
    await bench.write(block.REG_CORE_ENABLE, 0xFF)
    await bench.read(block.REG_CORE_STATUS)
    await bench.check_irq()
    await bench.finish()
