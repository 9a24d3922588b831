import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

import kyl_cover
from hard_core_env import HardCoreBench
from kyl_bench import load_profile
from kyl_model import channel, encoder, hard, profile_gen

CORE_ID = 3


async def bench_for(dut, name, **options):
    bench = HardCoreBench(dut, name, CORE_ID, **options)
    await bench.start()
    return bench


def noisy(bench, profile, rber):
    x, _, _ = encoder.random_codeword(profile, bench.np_rng)
    return x, channel.bsc(x, rber, bench.np_rng)


async def run_jobs(bench, jobs, factor=4):
    for job in jobs:
        bench.submit(job)
    await bench.wait_all(bench.budget(jobs, factor))
    await bench.settle()


@cocotb.test()
async def test_error_free(dut):
    """Codewords read without error stop before step 0 with 0 sweeps."""
    bench = await bench_for(dut, "error_free")
    names = ["z64", "z128", "production", "heavy"]
    jobs = []
    for index, name in enumerate(names):
        bench.write_bank(index, index & 1, load_profile(name), gen=index)
    for index, name in enumerate(names):
        profile = bench.banks[(index, index & 1)][0]
        x, _, _ = encoder.random_codeword(profile, bench.np_rng)
        job = bench.make_job(index, index, index & 1, x, codeword=x)
        assert job.expected.success and job.expected.sweeps == 0
        jobs.append(job)
    await run_jobs(bench, jobs)
    bench.report()


@cocotb.test()
async def test_every_z(dut):
    """Noisy codewords on the Z = 64, 128 and 256 profiles."""
    bench = await bench_for(dut, "every_z")
    names = ["z64", "z128", "production"]
    for index, name in enumerate(names):
        bench.write_bank(index, 0, load_profile(name), gen=7)
    jobs = []
    job_id = 0
    for index, name in enumerate(names):
        profile = bench.banks[(index, 0)][0]
        for rber in (1e-3, 2e-3, 4e-3):
            x, y = noisy(bench, profile, rber)
            jobs.append(bench.make_job(job_id, index, 0, y, codeword=x))
            job_id += 1
    await run_jobs(bench, jobs)
    bench.report()


@cocotb.test()
async def test_heavy_columns(dut):
    """Information columns of weight 5 to 8, two hard-list words each."""
    bench = await bench_for(dut, "heavy_columns")
    profile = load_profile("heavy")
    assert any(len([w for w in profile.hard_list if w[0] == c]) == 2 for c in range(profile.kb))
    bench.write_bank(2, 1, profile, gen=200)
    jobs = []
    for job_id, rber in enumerate([2e-3, 5e-3, 1e-2, 2e-2, 3e-2, 5e-3, 1e-2, 4e-2]):
        x, y = noisy(bench, profile, rber)
        jobs.append(bench.make_job(job_id + 40, 2, 1, y, codeword=x))
    await run_jobs(bench, jobs)
    bench.report()


def long_column_profile():
    """Columns of one to five words side by side, so long columns land beside short ones."""
    return profile_gen.make_profile(
        "long", z=64, mb=20, nb=32, kb=12, user_bytes=80, meta_bytes=4,
        weights=[20, 4, 17, 3, 13, 4, 9, 5, 4, 8, 16, 4], seed=11, command="test",
        avoid_six=False, ms_offset=1, bf_weight=1, sweep_limit=8,
        thresholds=[3, 3, 2, 2, 2, 2, 2, 2])


def pending_flip_reads(bench, profile, batches=10, batch=20):
    """Read words with three to five errors in the first column of five words. The column's flips
    clear the syndrome when its last word lands, while the flips that the next long column drew
    from the rows not yet landed are still on their way. Returns (codeword, read, step) of one
    such read that then decodes and of one other."""
    column = next(col for col, _, _ in profile.hard_list
                  if sum(word[0] == col for word in profile.hard_list) == hard.MAX_COLUMN_WORDS)
    decoded = other = None
    for _ in range(batches):
        codewords, reads = [], []
        for _ in range(batch):
            x, _, _ = encoder.random_codeword(profile, bench.np_rng)
            y = x.copy()
            lanes = bench.np_rng.choice(profile.z, int(bench.np_rng.integers(3, 6)), replace=False)
            y[column * profile.z + lanes] ^= 1
            codewords.append(x)
            reads.append(y)
        reads = np.array(reads)
        found = hard.zero_syndrome_with_pending(profile, reads)
        success = hard.decode_batch(profile, reads)[0]
        for index in np.flatnonzero(found >= 0):
            pick = (codewords[index], reads[index], int(found[index]))
            if decoded is None and success[index]:
                decoded = pick
            elif other is None:
                other = pick
        if decoded is not None and other is not None:
            break
    return [pick for pick in (decoded, other) if pick is not None]


@cocotb.test()
async def test_long_columns(dut):
    """Columns of up to five words, landing delay 10, with a zero syndrome read while flips of a
    long column are still landing."""
    bench = await bench_for(dut, "long_columns")
    profile = long_column_profile()
    assert hard.column_words(profile.hard_list) == 5
    bench.write_bank(1, 0, profile, gen=33)
    jobs = []
    for job_id, rber in enumerate([1e-3, 2e-3, 3e-3, 5e-3, 1e-2, 2e-3]):
        x, y = noisy(bench, profile, rber)
        jobs.append(bench.make_job(job_id + 80, 1, 0, y, codeword=x))

    picks = pending_flip_reads(bench, profile)
    assert picks, "no read word makes the syndrome zero with a flip pending"
    for index, (codeword, read, step) in enumerate(picks):
        job = bench.make_job(90 + index, 1, 0, read, codeword=codeword)
        assert job.expected.steps > step, "the model must go on past the zero syndrome"
        jobs.append(job)
    await run_jobs(bench, jobs)
    if not any(job.expected.success and job.expected.sweeps > 1 for job in jobs):
        bench.error("no decode of the long columns ran past its first sweep")
    bench.report()


@cocotb.test()
async def test_random_profiles(dut):
    """Random profiles within the commit limits, with random decoder settings."""
    bench = await bench_for(dut, "random_profiles")
    jobs_done = []
    gen = 0
    for round_index in range(10):
        profile = profile_gen.random_profile(bench.np_rng)
        prof_index, bank = bench.rng.randrange(4), bench.rng.randrange(2)
        gen = (gen + 1) % 256
        bench.write_bank(prof_index, bank, profile, gen=gen)
        bench.commit(prof_index, bank)
        jobs = []
        for _ in range(2):
            x, y = noisy(bench, profile, bench.rng.choice([0.0, 1e-3, 5e-3, 2e-2]))
            jobs.append(bench.make_job(len(jobs_done) + len(jobs), prof_index, bank, y,
                                       codeword=x))
        dut._log.info(f"profile z {profile.z} mb {profile.mb} nb {profile.nb} "
                      f"words {profile.hard_words} limit {profile.sweep_limit} "
                      f"thresholds {profile.thresholds} weight {profile.bf_weight}")
        await run_jobs(bench, jobs)
        jobs_done += jobs
    bench.report()


@cocotb.test()
async def test_back_to_back(dut):
    """Jobs of different Z and profiles back to back, decisions taken at full rate."""
    bench = await bench_for(dut, "back_to_back", out_ready_rate=1.0, result_ready_rate=1.0,
                            fill_gap_rate=0.0, load_gap_rate=0.0)
    names = ["z64", "production", "heavy", "z128"]
    for index, name in enumerate(names):
        bench.write_bank(index, 1 - (index & 1), load_profile(name), gen=index * 3)
    jobs = []
    previous = None
    for job_id in range(16):
        choice = bench.rng.choice([i for i in range(4) if i != previous])
        previous = choice
        profile = bench.banks[(choice, 1 - (choice & 1))][0]
        x, y = noisy(bench, profile, bench.rng.choice([0.0, 1e-3, 3e-3]))
        jobs.append(bench.make_job(job_id * 7 % 128, choice, 1 - (choice & 1), y, codeword=x))
    await run_jobs(bench, jobs)
    bench.report()


@cocotb.test()
async def test_load_overlap(dut):
    """A load into the spare buffer completes while the other buffer decodes."""
    bench = await bench_for(dut, "load_overlap", load_gap_rate=0.0)
    profile = load_profile("production")
    bench.write_bank(0, 0, profile, gen=1)
    jobs = []
    for job_id in range(6):
        x, y = noisy(bench, profile, 3e-3)
        jobs.append(bench.make_job(job_id + 100, 0, 0, y, codeword=x))
    await run_jobs(bench, jobs)
    overlapped = sum(1 for earlier, later in zip(jobs, jobs[1:])
                     if later.loaded_at is not None and earlier.finished_at is not None and
                     later.loaded_at < earlier.finished_at and earlier.expected.steps > 0)
    if overlapped == 0:
        bench.error("no load finished while the previous job was still decoding")
    bench.report()


@cocotb.test()
async def test_sweep_limit_failures(dut):
    """Decodes that reach the sweep limit report the exact syndrome weight and no data."""
    bench = await bench_for(dut, "sweep_limit")
    profile = load_profile("z64").copy()
    profile.sweep_limit = 3
    bench.write_bank(1, 0, profile, gen=9)
    long_profile = load_profile("heavy").copy()
    long_profile.sweep_limit = 16
    bench.write_bank(3, 1, long_profile, gen=10)
    jobs = []
    for job_id in range(5):
        x, y = noisy(bench, profile, 2e-2)
        jobs.append(bench.make_job(job_id, 1, 0, y, codeword=x))
    for job_id in range(3):
        x, y = noisy(bench, long_profile, 6e-2)
        jobs.append(bench.make_job(job_id + 10, 3, 1, y, codeword=x))
    failures = sum(1 for job in jobs if not job.expected.success)
    assert failures >= 4, "the stimulus must make the model fail"
    await run_jobs(bench, jobs)
    bench.report()


@cocotb.test()
async def test_stop_with_flips_pending(dut):
    """A zero syndrome read while a wrong flip is on its way must not stop the decoder."""
    bench = await bench_for(dut, "stop_pending")
    profile = load_profile("heavy")
    bench.write_bank(0, 1, profile, gen=0)
    candidates = []
    codewords = []
    for _ in range(400):
        x, _, _ = encoder.random_codeword(profile, bench.np_rng)
        y = x.copy()
        column = int(bench.np_rng.integers(0, profile.nb - 3))
        spots = bench.np_rng.integers(column * profile.z, (column + 3) * profile.z,
                                      int(bench.np_rng.integers(2, 6)))
        y[spots] ^= 1
        candidates.append(y)
        codewords.append(x)
    found = hard.zero_syndrome_with_pending(profile, np.array(candidates))
    picks = [i for i in np.flatnonzero(found >= 0)][:3]
    assert picks, "no read word makes the syndrome zero with a flip pending"
    jobs = []
    for job_id, pick in enumerate(picks):
        job = bench.make_job(job_id + 60, 0, 1, candidates[pick], codeword=codewords[pick])
        assert job.expected.steps > found[pick], "the model must go on past the zero syndrome"
        dut._log.info(f"job {job.job}: zero syndrome with flips pending at step {found[pick]}, "
                      f"stop at step {job.expected.steps}, {job.expected.sweeps} sweeps")
        jobs.append(job)
    await run_jobs(bench, jobs)
    if not bench.errors:
        kyl_cover.hit("zero syndrome with flips pending, decode went on")
    bench.report()


@cocotb.test()
async def test_commit_invalidation(dut):
    """A commit drops a cache of that profile and bank even when the generation comes back."""
    bench = await bench_for(dut, "commit_invalidation")
    first = load_profile("z64")
    second = load_profile("heavy")
    bench.write_bank(2, 0, first, gen=4)
    x, y = noisy(bench, first, 2e-3)
    await run_jobs(bench, [bench.make_job(1, 2, 0, y, codeword=x)])

    # same tag again: the cache is kept
    x, y = noisy(bench, first, 2e-3)
    await run_jobs(bench, [bench.make_job(2, 2, 0, y, codeword=x)])
    fills_before = len(bench.fill.requests)

    # commits of other banks leave it alone
    bench.commit(2, 1)
    bench.commit(3, 0)
    x, y = noisy(bench, first, 2e-3)
    await run_jobs(bench, [bench.make_job(3, 2, 0, y, codeword=x)])
    if len(bench.fill.requests) != fills_before:
        bench.error("a commit of another bank caused a refill")

    # bank rewritten and committed with the generation it had 256 commits ago
    bench.write_bank(2, 0, second, gen=4)
    bench.commit(2, 0)
    for _ in range(3):
        await FallingEdge(dut.clk)
    x, y = noisy(bench, second, 5e-3)
    await run_jobs(bench, [bench.make_job(4, 2, 0, y, codeword=x)])
    if len(bench.fill.requests) == fills_before:
        bench.error("no refill after the commit of the cached bank")
    bench.report()


@cocotb.test()
async def test_reset_mid_decode(dut):
    """A reset during a decode and a load leaves no trace in the next jobs."""
    bench = await bench_for(dut, "reset_mid_decode")
    profile = load_profile("production")
    bench.write_bank(0, 0, profile, gen=1)
    for job_id in range(2):
        x, y = noisy(bench, profile, 4e-3)
        bench.submit(bench.make_job(job_id, 0, 0, y, codeword=x))
    for _ in range(profile.beats + 300):
        await FallingEdge(dut.clk)
    await bench.reset()
    for job_id in range(2, 4):
        x, y = noisy(bench, profile, 2e-3)
        bench.submit(bench.make_job(job_id, 0, 0, y, codeword=x))
    jobs = [bench.jobs[j] for j in (2, 3)]
    await bench.wait_all(bench.budget(jobs))
    await bench.settle()
    bench.report()


@cocotb.test()
async def test_slow_fill(dut):
    """Fill words arrive sparsely among other cores' words; loads finish long before the cache."""
    bench = await bench_for(dut, "slow_fill", fill_gap_rate=0.85, fill_noise_rate=0.6)
    names = ["z64", "heavy", "z128"]
    for index, name in enumerate(names):
        bench.write_bank(index, 0, load_profile(name), gen=50 + index)
    jobs = []
    for job_id in range(6):
        choice = job_id % 3
        x, y = noisy(bench, bench.banks[(choice, 0)][0], 2e-3)
        jobs.append(bench.make_job(job_id + 20, choice, 0, y, codeword=x))
    await run_jobs(bench, jobs, factor=12)
    bench.report()


@cocotb.test()
async def test_largest_profiles(dut):
    """Profiles at the limits: 1,024 circulants on 20 rows and 160 columns, and N = 38,912."""
    bench = await bench_for(dut, "largest_profiles")
    wide = profile_gen.make_profile(
        "wide", z=128, mb=20, nb=160, kb=140, user_bytes=2000, meta_bytes=232,
        weights=[8] * 3 + [7] * 137, seed=5, command="test", avoid_six=False, ms_offset=1,
        bf_weight=1, sweep_limit=6, thresholds=[6, 5, 4, 4, 3, 3, 3, 3])
    assert wide.soft_count == 1024
    tall = profile_gen.make_profile(
        "tall", z=256, mb=20, nb=152, kb=132, user_bytes=4096, meta_bytes=124,
        weights=[4] * 132, seed=6, command="test", avoid_six=False, ms_offset=1, bf_weight=0,
        sweep_limit=5, thresholds=[3, 2, 2, 2, 2, 2, 2, 2])
    assert tall.n == 38912
    bench.write_bank(1, 1, wide, gen=0)
    bench.write_bank(2, 0, tall, gen=255)
    jobs = []
    for job_id, (prof_index, bank, rber) in enumerate([(1, 1, 3e-3), (2, 0, 1e-3), (1, 1, 1e-2),
                                                       (2, 0, 0.0)]):
        profile = bench.banks[(prof_index, bank)][0]
        x, y = noisy(bench, profile, rber)
        jobs.append(bench.make_job(127 - job_id, prof_index, bank, y, codeword=x))
    await run_jobs(bench, jobs)
    bench.report()


@cocotb.test()
async def test_decode_cycles(dut):
    """Decode time from the end of the load: the tail of the syndrome build, the steps run, D,
    and the weight count of a failed decode."""
    bench = await bench_for(dut, "decode_cycles", out_ready_rate=1.0, result_ready_rate=1.0,
                            fill_gap_rate=0.0, fill_noise_rate=0.0, load_gap_rate=0.0)
    profile = load_profile("production")
    bench.write_bank(0, 0, profile, gen=3)
    x, _, _ = encoder.random_codeword(profile, bench.np_rng)
    await run_jobs(bench, [bench.make_job(0, 0, 0, x, codeword=x)])
    overheads = []
    for job_id, rber in enumerate([0.0, 1e-3, 1e-3, 2e-3, 4e-2]):
        x, y = noisy(bench, profile, rber)
        job = bench.make_job(job_id + 1, 0, 0, y, codeword=x)
        await run_jobs(bench, [job])
        seen = (job.first_out_at if job.expected.success else job.finished_at) - job.loaded_at
        model = max(1, profile.hard_words + 7 - profile.beats) + job.expected.steps + hard.HARD_D
        if not job.expected.success:
            model += profile.mb + 8
        overheads.append(seen - model)
        dut._log.info(f"job {job.job}: {seen} cycles from load to result, model cost {model}")
    if max(overheads) > 12 or min(overheads) < -12:
        bench.error(f"decode time differs from the specified cost by {overheads} cycles")
    bench.report()


@cocotb.test()
async def test_empty_columns(dut):
    """Columns without circulants still take one hard-list word with no valid pair."""
    bench = await bench_for(dut, "empty_columns")
    jobs_done = 0
    for round_index in range(3):
        profile = profile_gen.random_profile(bench.np_rng, z=[64, 128, 256][round_index],
                                             empty_columns=0.15)
        assert any(not pairs for _, pairs, _ in profile.hard_list)
        bench.write_bank(round_index, 0, profile, gen=round_index)
        jobs = []
        for _ in range(2):
            x, y = noisy(bench, profile, 2e-3)
            jobs.append(bench.make_job(jobs_done, round_index, 0, y, codeword=x))
            jobs_done += 1
        await run_jobs(bench, jobs)
    bench.report()


def broken_lists(profile):
    """Hard lists that break the list rules in different ways, each with its description."""
    words = [(c, list(pairs), last) for c, pairs, last in profile.hard_list]
    cases = []
    cases.append(("no last flag at the end", words[:-1] + [(words[-1][0], words[-1][1], False)]))
    cases.append(("no last flag anywhere", [(c, pairs, False) for c, pairs, _ in words]))
    cases.append(("row and column beyond the matrix",
                  [(c + 100 if i % 7 == 0 else c, [(r + 12, s) for r, s in pairs], last)
                   for i, (c, pairs, last) in enumerate(words)]))
    cases.append(("shifts beyond Z", [(c, [(r, 255 - s) for r, s in pairs], last)
                                      for c, pairs, last in words]))
    cases.append(("columns out of order", words[len(words) // 2:] + words[:len(words) // 2]))
    return cases


@cocotb.test()
async def test_broken_lists(dut):
    """A hard list that breaks the rules decodes to anything but never hangs the core."""
    bench = await bench_for(dut, "broken_lists")
    good = load_profile("heavy")
    bench.write_bank(0, 0, good, gen=0)
    for index, (text, hard_list) in enumerate(broken_lists(good)):
        broken = good.copy()
        broken.hard_list = hard_list
        broken.sweep_limit = 3
        bench.write_bank(1, index & 1, broken, gen=index)
        dut._log.info(f"broken list: {text}")
        x, y = noisy(bench, good, 1e-2)
        bad_job = bench.make_job(2 * index, 1, index & 1, y, undefined=True)
        x, y = noisy(bench, good, 3e-3)
        good_job = bench.make_job(2 * index + 1, 0, 0, y, codeword=x)
        await run_jobs(bench, [bad_job, good_job])
    bench.report()
