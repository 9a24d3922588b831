import cocotb

from kyl_bench import load_profile
from soft_core_env import codeword, one_sense_llr
from soft_core_jobs import bench_for, TEST_LIMIT_NS


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_load_after_cancel_waits_for_fill(dut):
    """A context cancelled while its schedule fill is still arriving takes its next load only
    once that fill has ended, and the next job decodes with its own profile."""
    bench = await bench_for(dut, "load_waits_for_fill", fill_gap_rate=0.8, fill_noise_rate=0.0,
                            fill_ready_rate=1.0)
    production = load_profile("production")
    small = load_profile("z64")
    bench.write_bank(0, 0, production, gen=3)
    bench.write_bank(1, 1, small, gen=9)
    reached = 0
    for case in range(4):
        ctx = case & 1
        x = codeword(bench, production)
        cancelled = bench.make_job(2 * case, 0, 0, one_sense_llr(bench, production, x, 2e-3), 10,
                                   host=1)
        cancelled.outcome = "cancel"
        bench.submit(cancelled, ctx, abort_after=1)
        await bench.wait_until(lambda: bench.load is None and not bench.load_queue, 2000,
                               "aborted load")
        bench.pulse("cancel", ctx)
        await bench.wait_job(cancelled, 20)

        # the fill of the cancelled job must still be under way for the case to count
        if bench.fill.queue:
            reached += 1
        x = codeword(bench, small)
        follower = bench.make_job(2 * case + 1, 1, 1, one_sense_llr(bench, small, x, 3e-3), 30,
                                  host=case >> 1, codeword=x)
        bench.submit(follower, ctx)
        await bench.wait_job(follower, bench.budget_cycles([cancelled, follower]))
    if reached < 2:
        bench.error(f"a fill was still arriving at the next load in {reached} of 4 cases")
    await bench.settle()
    bench.report()
