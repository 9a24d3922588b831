import cocotb

from kyl_model import block
from kyl_model.block import SCHED_WORD0_RESET, sched_word1

import codes
from bench import Bench
from test_top_sched import ALL_CLASSES, reads_in, stall_elections

# hard cores take every class, the soft cores none
HARD_ONLY = [0xF] * 6 + [0, 0]


def eligible_soft(bench, job_id):
    try:
        return bool(bench.dut.soft_eligible.value.to_unsigned() >> job_id & 1)
    except (AttributeError, ValueError):
        return False


@cocotb.test()
async def test_abort_waiting_jobs(dut):
    """Aborts of jobs that wait for a hard core with every class mask clear, and of jobs that
    wait for a soft core after a failed hard decode; each completes aborted at once."""
    bench = Bench(dut, seed=611, max_cycles=300_000, cpl_ready=1.0)
    await bench.start()
    tiny = codes.get_profile("tiny")
    mid = codes.get_profile("mid")
    await bench.setup({0: tiny, 1: mid})

    # ready jobs of every class
    await stall_elections(bench)
    waiting = list(range(0, 8))
    for job in waiting:
        bench.submit(job, bench.new_page(tiny, rber=0.002), job_class=job % 4)
    await reads_in(bench, waiting)
    await bench.cycles(100)
    if bench.completions:
        bench.error(f"{len(bench.completions)} jobs completed with every class mask clear")
    for job in waiting[::2]:
        await bench.write(block.REG_ABORT, job)
    # the model decodes a read when it arrives, but no core took these jobs before their abort
    bench.model.counters["hard_decodes"][0] -= len(waiting[::2])
    await bench.cycles(200)
    aborted = [job.id for _, job in bench.completions]
    if sorted(aborted) != waiting[::2]:
        bench.error(f"jobs {sorted(aborted)} completed after aborts of {waiting[::2]} while "
                    f"every mask was clear")

    # soft-ready jobs, held off the soft cores by their masks
    await bench.load_sched(SCHED_WORD0_RESET, sched_word1(HARD_ONLY))
    failing = list(range(20, 26))
    for job in failing:
        bench.submit(job, bench.new_page(mid, rber=0.08), profile=1, job_class=job % 4,
                      iter_budget=1)
    if bench.soft_cores:
        await bench.wait_for(lambda: all(eligible_soft(bench, job) for job in failing), 60_000,
                             "the failed hard decodes to wait for a soft core")
        for job in failing[::2]:
            await bench.write(block.REG_ABORT, job)
        await bench.cycles(200)
    await bench.load_sched(SCHED_WORD0_RESET, sched_word1(ALL_CLASSES))
    await bench.finish()
    statuses = {job.id: job.completion["status"] for _, job in bench.completions}
    late = [job for job in waiting[::2] + failing[::2] if statuses.get(job) != block.STATUS_ABORTED]
    if late:
        bench.error(f"aborted waiting jobs {late} completed other than aborted")
    bench.assert_clean()


@cocotb.test()
async def test_profile_without_user_data(dut):
    """A profile with no user data and no metadata: every job completes ok without a data write."""
    bench = Bench(dut, seed=612, max_cycles=200_000)
    await bench.start()
    empty = codes.get_profile("tiny").copy()
    empty.user_bytes = 0
    empty.meta_bytes = 0
    await bench.setup({0: empty})
    jobs = [bench.submit(job, bench.new_page(empty, rber=0.002)) for job in range(12)]
    await bench.wait_subs(jobs)
    await bench.finish()
