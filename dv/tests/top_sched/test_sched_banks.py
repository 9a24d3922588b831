import cocotb
from cocotb.triggers import Lock

from kyl_model import block

import codes
from sched_env import (RETRY_OFFSETS, SchedBench, SwappedProfile, Traffic, discriminating_page,
                       double_crc_codeword, length_variant, retry_loop, shift_variant, swap_loop)


@cocotb.test()
async def test_bank_swaps(dut):
    """Two profiles swap banks between code variants under mixed traffic, with the retry table
    swapped beside them: every job completes ok with the banks current at its admission, and a
    write into the current bank or into a bank a live job holds is refused."""
    bench = SchedBench(dut, seed=521, max_cycles=60_000, cpl_ready=0.9)
    await bench.start()
    base = codes.get_profile("tiny")
    other = codes.get_profile("mid")
    slots = [SwappedProfile(bench, 0, [shift_variant(base, k) for k in range(3)]),
             SwappedProfile(bench, 1, [shift_variant(base, k) for k in (3, 4, 5)])]
    await bench.write(block.REG_EPOCH, 7)
    for slot in slots:
        await slot.load(Lock(), 0)
        slot.swaps = 0
    await bench.load_profile(2, other)
    await bench.load_retry(RETRY_OFFSETS[0])
    await bench.load_llr()

    traffic = Traffic(bench, ids=range(0, 112))
    pins = Traffic(bench, ids=range(112, 128))
    running = [True]

    def submit_one():
        kind = bench.rng.random()
        klass = bench.rng.choice([0, 0, 1, 2, 3])
        if kind < 0.15:
            traffic.submit(bench.new_page(other, rber=bench.rng.choice([0.0, 0.002, 0.08])),
                           profile=2, job_class=klass)
            return
        slot = slots[bench.rng.randrange(2)]
        if kind < 0.35:
            page = bench.lazy_page(discriminating_page(bench, slot, failing_first=True))
            traffic.submit(page, profile=slot.index, job_class=klass,
                           retry_list=bench.rng.choice([1, 2]))
        else:
            traffic.submit(bench.lazy_page(discriminating_page(bench, slot)),
                           profile=slot.index, job_class=klass)

    def refill(job, record):
        if running[0]:
            submit_one()
    traffic.on_done.append(refill)
    for _ in range(40):
        submit_one()

    lock = Lock()
    swaps = 8
    tasks = [cocotb.start_soon(swap_loop(bench, lock, slot, swaps, pins)) for slot in slots]
    tasks.append(cocotb.start_soon(retry_loop(bench, lock, 4, RETRY_OFFSETS)))
    for task in tasks:
        await task
    running[0] = False
    await bench.drain()

    statuses = [job.completion["status"] for job in bench.admitted
                if job.sub["profile"] in (0, 1)]
    bad = sum(1 for status in statuses if status != block.STATUS_OK)
    bench.log.info("%d profile swaps, %d jobs on swapped profiles, %d not ok",
                   sum(slot.swaps for slot in slots), len(statuses), bad)
    if bad:
        bench.error(f"{bad} jobs on swapped profiles did not complete ok")
    await bench.finish()


@cocotb.test()
async def test_commit_cycle_binding(dut):
    """Submissions every cycle around a profile commit: a job admitted in the cycle that the
    commit is answered binds to the old bank, one admitted with the commit's pready to the new.
    The banks hold codes of one H with different metadata lengths, so the length of each job's
    output tells its bank."""
    bench = SchedBench(dut, seed=522, max_cycles=60_000, cpl_ready=1.0, sub_gap=0.0)
    await bench.start()
    base = codes.get_profile("tiny").copy()
    base.user_bytes = 36
    shorter = length_variant(base, 20)
    longer = length_variant(base, 24)
    await bench.setup({0: shorter})
    await bench.load_profile(0, longer)
    lengths = {56: "short", 60: "long"}
    names = {0: None, 1: None}
    names[bench.model.tables[0].current] = "long"
    names[1 - bench.model.tables[0].current] = "short"

    def make(job):
        x, user, meta = double_crc_codeword(shorter, longer, bench.nprng)
        return x, x.copy(), user, meta

    offsets = {}
    for trial in range(12):
        first = len(bench.admitted)
        for job in range(trial * 10 % 120, trial * 10 % 120 + 10):
            bench.submit(job, bench.lazy_page(make))
        await bench.cycles(trial % 6)
        before = bench.model.tables[0].current
        await bench.write(block.REG_COMMIT, 0)
        ready = bench.apb_commit_cycles[-1]
        await bench.drain(settle=20)
        for job in bench.admitted[first:]:
            record = next(r for r in job.steps if r.beats is not None)
            written = len(record.check.data)
            seen = None
            for _, strobe in record.writes_seen.values():
                if strobe != (1 << 64) - 1:
                    seen = bin(strobe).count("1")
            wanted = names[before] if job.admit_cycle < ready else names[1 - before]
            got = lengths.get(seen if seen is not None else written)
            offsets.setdefault(job.admit_cycle - ready, set()).add(got == wanted)
            if got != wanted:
                bench.error(f"job {job.id} admitted {job.admit_cycle - ready} cycles from the "
                            f"commit's pready was decoded with the {got} code, expected "
                            f"{wanted}")
    near = {offset: ok for offset, ok in offsets.items() if -3 <= offset <= 3}
    bench.log.info("admission offsets from pready and agreement: %s", sorted(near.items()))
    for offset in (-1, 0):
        if offset not in offsets:
            bench.error(f"no admission landed {offset} cycles from a commit's pready")
    await bench.finish()


@cocotb.test()
async def test_bank_refusals(dut):
    """Table window rules with jobs holding references: exact reference counts of profile, LLR
    and retry banks, refused writes that leave TBL_ADDR alone, commits back to a referenced
    bank, and caches that refill after each commit."""
    bench = SchedBench(dut, seed=523, max_cycles=60_000, cpl_ready=1.0)
    await bench.start()
    base = codes.get_profile("tiny")
    variants = [shift_variant(base, k) for k in range(3)]
    slot = SwappedProfile(bench, 0, variants)
    await slot.load(Lock(), 0)
    await bench.load_retry(RETRY_OFFSETS[0])
    await bench.load_llr()
    lock = Lock()

    # every hard core decodes the first variant once
    for job in range(12):
        bench.submit(job, bench.lazy_page(discriminating_page(bench, slot)))
    await bench.drain(settle=20)

    # three held jobs: exact counts on every table they bind to
    held = [bench.lazy_page(discriminating_page(bench, slot)) for _ in range(3)]
    for job, page in enumerate(held):
        bench.hold(page)
        bench.submit(20 + job, page, job_class=job)
    await bench.wait_for(lambda: len(bench.seq_model.held) == 3, 5000, "three held requests")
    current = {t: bench.model.tables[t].current for t in (0, block.TABLE_LLR, block.TABLE_RETRY)}
    for table_id, bank in current.items():
        await bench.write(block.REG_TBL_ADDR, (table_id << 16) | (bank << 12))
        await bench.read(block.REG_REFCOUNT, expect=3)
        await bench.write(block.REG_TBL_DATA2, 0, expect="refused")
        await bench.read(block.REG_TBL_ADDR)
        await bench.write(block.REG_TBL_ADDR, (table_id << 16) | ((1 - bank) << 12))
        await bench.read(block.REG_REFCOUNT, expect=0)

    # outside the table, and a table that does not exist
    for table_id, index in ((block.TABLE_LLR, 8), (block.TABLE_RETRY, 16),
                            (block.TABLE_SCHED, 2), (7, 0)):
        bank = 1 - bench.model.tables[min(table_id, 6)].current
        await bench.write(block.REG_TBL_ADDR, (table_id << 16) | (bank << 12) | index)
        await bench.write(block.REG_TBL_DATA2, 0, expect="refused")
        await bench.read(block.REG_TBL_ADDR)
    await bench.write(block.REG_COMMIT, 7, expect="refused")

    # commit away and back while the held jobs reference the first bank: both accepted
    await slot.load(lock, 1)
    await bench.write(block.REG_TBL_ADDR, (1 - slot.current) << 12)
    await bench.read(block.REG_REFCOUNT, expect=3)
    await bench.write(block.REG_COMMIT, 0)
    await bench.read(block.REG_BANK_STATUS)
    first = len(bench.admitted)
    for job in range(12):
        bench.submit(40 + job, bench.lazy_page(discriminating_page(bench, slot)))
    await bench.wait_for(lambda: len(bench.admitted) - first == 12 and
                         all(job.completion is not None for job in bench.admitted[first:]),
                         10_000, "jobs on the recommitted bank")
    bench.release_pages(held)
    await bench.drain(settle=20)

    # rewrite a bank that every core cached, under its next generation
    for round_number in range(4):
        await slot.load(lock, (round_number + 2) % 3)
        for job in range(12):
            bench.submit(60 + job, bench.lazy_page(discriminating_page(bench, slot)))
        await bench.drain(settle=20)
    await bench.finish()
