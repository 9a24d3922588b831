import cocotb
from cocotb.triggers import Lock

from kyl_model import block

import codes
from drain_env import (CTX_RUNNING, CTX_SUSPENDED, FIRST_SOFT, DrainBench, find_context,
                       setup_pool, soft_page, wait_context)
from sched_env import SwappedProfile, discriminating_page, shift_variant

ONLY_SOFT0 = 0xFF & ~(1 << (FIRST_SOFT + 1))


class RefcountWatch:
    """REFCOUNT of one bank read now and then, each read judged against the model with a few
    cycles of slack around completions."""

    def __init__(self, bench, table_id, bank):
        self.bench = bench
        self.address = (table_id << 16) | (bank << 12)
        self.table_id = table_id
        self.bank = bank
        self.reads = []

    async def sample(self):
        bench = self.bench
        await bench.write(block.REG_TBL_ADDR, self.address)
        value = await bench.read(block.REG_REFCOUNT, check=False)
        cycle = bench.apb_log[-1]["cycle"]
        expected = bench.model.refcount_of(self.table_id, self.bank)
        recent = any(cycle - done <= 4 for done, _ in bench.completions[-4:])
        if value != expected and not (recent and abs(value - expected) <= 1):
            bench.error(f"REFCOUNT of table {self.table_id} bank {self.bank} reads {value} at "
                        f"cycle {cycle}, the model holds {expected}")
        self.reads.append((cycle, value))
        return value


@cocotb.test()
async def test_swap_while_preempted(dut):
    """A profile bank committed while a background job is suspended: the job resumes and
    completes with its old bank, later jobs bind to the new one, and the old bank's
    reference count falls to zero only when the job completes."""
    bench = DrainBench(dut, 621, max_cycles=150_000, cpl_ready=1.0)
    await bench.start()
    bench.require_probes()
    base = codes.get_profile("mid")
    variants = [shift_variant(base, 0), shift_variant(base, 1)]
    slot = SwappedProfile(bench, 0, variants)
    await setup_pool(bench, {}, enable=ONLY_SOFT0)
    lock = Lock()
    await slot.load(lock, 0)
    old_bank = slot.current

    background = bench.submit(1, soft_page(bench, min_iterations=12, rber=0.025, tries=200),
                              job_class=2, iter_budget=30)
    await wait_context(bench, lambda b: find_context(b, 0, state=CTX_RUNNING, job=1), 40_000,
                       "the background job to run")
    host = bench.submit(2, soft_page(bench, soft_ok=False, rber=0.08), job_class=0)
    await wait_context(bench, lambda b: find_context(b, 0, state=CTX_SUSPENDED, job=1), 40_000,
                       "the host job to preempt the background job")

    await slot.load(lock, 1)
    if not find_context(bench, 0, state=CTX_SUSPENDED, job=1):
        bench.error("the background job was no longer suspended when the commit completed")
    watch = RefcountWatch(bench, 0, old_bank)
    if await watch.sample() == 0:
        bench.error("the old bank reads a reference count of zero while a job bound to it is "
                    "suspended")
    later = [bench.submit(job, bench.lazy_page(discriminating_page(bench, slot)), job_class=0)
             for job in (3, 4, 5)]
    later.append(bench.submit(6, soft_page(bench), job_class=1))

    while not background.get("completed"):
        await watch.sample()
        await bench.cycles(bench.rng.randint(20, 80))
    await bench.wait_subs([host] + later, 80_000)
    await watch.sample()

    job = next(j for j in bench.admitted if j.id == 1)
    if job.binding.profile_bank != old_bank:
        bench.error("the background job was not bound to the old bank")
    for sub in later:
        bound = next(j for j in reversed(bench.admitted) if j.id == sub["job"])
        if bound.binding.profile_bank == old_bank:
            bench.error(f"job {sub['job']}, submitted after the commit, is bound to the old bank")
    nonzero = [cycle for cycle, value in watch.reads if value]
    if not nonzero:
        bench.error("REFCOUNT of the old bank never read nonzero")
    await bench.finish()
