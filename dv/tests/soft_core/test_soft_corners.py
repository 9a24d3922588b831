import cocotb
import numpy as np

from kyl_bench import load_profile
from kyl_model import profile_gen
from kyl_model.profile import Profile
from soft_core_env import codeword, gaussian_llr, one_sense_llr
from soft_core_jobs import bench_for, noisy_llr, run_jobs, TEST_LIMIT_NS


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


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_fill_request_host(dut):
    """Every schedule-cache fill request comes on the line of the context that asked for it and
    carries the host flag of its load."""
    bench = await bench_for(dut, "fill_request_host")
    for index, name in enumerate(["z64", "z128", "heavy"]):
        bench.write_bank(index, index & 1, load_profile(name), gen=11 + index)
    job_id = 0
    for prof_index, host in [(0, 1), (1, 0), (2, 1), (0, 0), (1, 1), (2, 0)]:
        profile = bench.banks[(prof_index, prof_index & 1)][0]
        x = codeword(bench, profile)
        job = bench.make_job(job_id, prof_index, prof_index & 1,
                             one_sense_llr(bench, profile, x, 2e-3), 20, host=host, codeword=x)
        seen = len(bench.fill.answers)
        ctx = job_id & 1
        bench.submit(job, ctx)
        await bench.wait_job(job, bench.budget_cycles([job]))
        answers = bench.fill.answers[seen:]
        if not answers:
            bench.error(f"job {job_id} on profile {prof_index} loaded without a fill request")
        for cycle, line, request in answers:
            if line != ctx or request["host"] != host:
                bench.error(f"cycle {cycle}: fill request {request} on line {line} for job "
                            f"{job_id} in context {ctx}, whose load_desc.host is {host}")
        job_id += 1
    await bench.settle()
    bench.report()


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_commit_in_claim_cycle(dut):
    """A commit of the bank that a load claims in that same cycle drops the new tag, so the next
    load of that bank into the context fills again."""
    bench = await bench_for(dut, "commit_in_claim_cycle", load_gap_rate=0.0)
    profile = load_profile("z64")
    bench.write_bank(1, 0, profile, gen=6)
    drive_load = bench.drive_load
    armed = []

    # the first beat of a load into a free context is its claim
    def drive_load_with_commit():
        before = bench.load_beat
        drive_load()
        if armed and before is None and bench.load_beat == 0:
            bench.commit(*armed.pop())

    bench.drive_load = drive_load_with_commit
    fills = []
    for job_id, ctx, commit in [(1, 0, True), (2, 0, False), (3, 1, True), (4, 1, False),
                                (5, 1, False)]:
        if commit:
            armed.append((1, 0))
        x = codeword(bench, profile)
        job = bench.make_job(job_id, 1, 0, one_sense_llr(bench, profile, x, 3e-3), 20,
                             host=job_id & 1, codeword=x)
        before = len(bench.fill.requests)
        bench.submit(job, ctx)
        await bench.wait_job(job, bench.budget_cycles([job]))
        fills.append(len(bench.fill.requests) - before)
    if fills != [1, 1, 1, 1, 0]:
        bench.error(f"fill requests per job {fills}, expected [1, 1, 1, 1, 0]")
    await bench.settle()
    bench.report()


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_short_noisy(dut):
    """A few noisy codewords of Z = 64 and Z = 128 through one-sense and three-sense maps, on
    both contexts, with small budgets so that a wrong decode ends the test early."""
    bench = await bench_for(dut, "short_noisy")
    for index, name in enumerate(["z64", "z128"]):
        bench.write_bank(index, index, load_profile(name), gen=3 + index)
    placed = []
    for job_id, (index, rber, sense) in enumerate([(0, 6e-3, 1), (1, 4e-3, 3), (0, 1e-2, 3),
                                                   (1, 3e-3, 1)]):
        profile = bench.banks[(index, index)][0]
        x = codeword(bench, profile)
        job = bench.make_job(job_id, index, index, noisy_llr(bench, profile, x, rber, sense),
                             6 + job_id, host=job_id & 1, codeword=x)
        placed.append((job, job_id & 1))
    await run_jobs(bench, placed, margin=1000)
    bench.report()


def widest_profile():
    """20 x 160 blocks at Z = 64 with 1,024 circulants, the most that a commit accepts."""
    profile = profile_gen.make_profile(
        "widest", z=64, mb=20, nb=160, kb=140, user_bytes=1000, meta_bytes=116,
        weights=[8] * 3 + [7] * 137, seed=21, command="dv/tests/soft_core/test_soft_corners.py",
        avoid_six=False, ms_offset=1, bf_weight=1, sweep_limit=6,
        thresholds=[6, 5, 4, 4, 3, 3, 3, 3])
    assert (profile.mb, profile.nb, profile.z, profile.soft_count) == (20, 160, 64, 1024)
    return profile


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_largest_soft_list(dut):
    """A list of 1,024 circulants in 20 layers over 160 block columns: clean, corrected and
    uncorrectable codewords on both contexts, two of them resident at once."""
    bench = await bench_for(dut, "largest_soft_list")
    profile = widest_profile()
    bench.write_bank(3, 1, profile, gen=255)

    # clean words first, then noisy ones picked so the model both corrects and gives up
    placed = []
    for job_id in range(2):
        x = codeword(bench, profile)
        job = bench.make_job(job_id, 3, 1, one_sense_llr(bench, profile, x, 0), 4,
                             host=job_id, codeword=x)
        assert job.expected.success and job.expected.iterations == 1
        placed.append((job, job_id))
    await run_jobs(bench, placed)

    # gaussian channel sigma, or None for a three-sense read, and whether the model corrects it
    wanted = [(0.42, True), (None, True), (0.6, False), (0.45, True)]
    placed = []
    for job_id, (sigma, corrected) in enumerate(wanted, start=2):
        for _ in range(40):
            x = codeword(bench, profile)
            llr = noisy_llr(bench, profile, x, 6e-3, 3) if sigma is None else \
                gaussian_llr(bench, x, sigma, scale=1.5)
            job = bench.make_job(job_id, 3, 1, llr, 8, host=job_id & 1, codeword=x)
            if job.expected.success == corrected and job.expected.iterations > 1:
                break
        else:
            raise AssertionError(f"no stimulus for job {job_id} in 40 tries")
        placed.append((job, job_id & 1))
    dut._log.info("model outcomes (success, iterations, weight): " + str(
        [(j.expected.success, j.expected.iterations, j.expected.syndrome_weight)
         for j, _ in placed]))
    await run_jobs(bench, placed)
    bench.report()


def longest_profile(rng):
    """N = 38,912 at Z = 256 with 1,024 circulants on 20 rows, every lane of every edge in use.

    Shifts are drawn without a girth target, because the planner takes about a minute at this
    size and the test needs only a valid list.
    """
    mb, kb, z = 20, 132, 256
    base = profile_gen.dual_diagonal(kb, mb)
    degree = np.zeros(mb, dtype=int)
    for row, _, _ in base:
        degree[row] += 1
    for column, weight in enumerate([8] * 59 + [7] * 73):
        for row in profile_gen.pick_rows(degree, weight, rng):
            degree[row] += 1
            base.append((row, column, int(rng.integers(z))))
    profile = Profile(z=z, mb=mb, nb=kb + mb, kb=kb, user_bytes=4000, meta_bytes=220, base=base,
                      ms_offset=1, sweep_limit=6, name="longest")
    profile.soft_list = profile_gen.order_layers(profile)
    profile.check()
    assert (profile.n, profile.soft_count) == (38912, 1024)
    return profile


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_longest_soft_list(dut):
    """The longest codeword with the longest list: a clean, a corrected and an uncorrectable
    codeword of N = 38,912 with 1,024 circulants, on both contexts."""
    bench = await bench_for(dut, "longest_soft_list")
    profile = longest_profile(bench.np_rng)
    bench.write_bank(0, 0, profile, gen=1)
    placed = []
    for job_id, (sigma, corrected) in enumerate([(None, True), (0.42, True), (0.6, False)]):
        for _ in range(20):
            x = codeword(bench, profile)
            llr = one_sense_llr(bench, profile, x, 0) if sigma is None else \
                gaussian_llr(bench, x, sigma, scale=1.5)
            job = bench.make_job(job_id, 0, 0, llr, 6, host=job_id & 1, codeword=x)
            clean = job.expected.iterations == 1
            if job.expected.success == corrected and clean == (sigma is None):
                break
        else:
            raise AssertionError(f"no stimulus for job {job_id} in 20 tries")
        placed.append((job, job_id & 1))
    dut._log.info("model outcomes (success, iterations, weight): " + str(
        [(j.expected.success, j.expected.iterations, j.expected.syndrome_weight)
         for j, _ in placed]))
    await run_jobs(bench, placed)
    bench.report()
