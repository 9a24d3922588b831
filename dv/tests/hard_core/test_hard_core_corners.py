import cocotb

from hard_core_env import HardCoreBench
from kyl_bench import load_profile
from kyl_model import channel, encoder, profile

CORE_ID = 3


async def bench_for(dut, name, **options):
    bench = HardCoreBench(dut, name, CORE_ID, **options)
    await bench.start()
    return bench


def noisy_jobs(bench, names, rates, first_id, per_profile):
    jobs = []
    for index, name in enumerate(names):
        profile = bench.banks[(index, 0)][0]
        for number in range(per_profile):
            x, _, _ = encoder.random_codeword(profile, bench.np_rng)
            y = channel.bsc(x, rates[number % len(rates)], bench.np_rng)
            jobs.append(bench.make_job(first_id + len(jobs), index, 0, y, codeword=x))
    return jobs


@cocotb.test()
async def test_load_pauses(dut):
    """Loads that pause for most cycles, so the syndrome build reaches columns not loaded yet."""
    bench = await bench_for(dut, "load_pauses", load_gap_rate=0.9)
    names = ["z64", "z128", "production"]
    for index, name in enumerate(names):
        bench.write_bank(index, 0, load_profile(name), gen=index + 20)
    jobs = noisy_jobs(bench, names, [0.0, 2e-3], 0, 3)
    for job in jobs:
        bench.submit(job)
    await bench.wait_all(bench.budget(jobs, factor=12))
    await bench.settle()
    bench.report()


def short_code(columns):
    """A code of two or three block columns, whose hard list comes round again while the
    decisions of its last column are still on their way."""
    if columns == 2:
        base = [(0, 0, 5), (0, 1, 0)]
    else:
        base = [(0, 0, 5), (0, 1, 0), (1, 0, 9), (1, 1, 0), (1, 2, 0)]
    return profile.Profile(z=64, mb=columns - 1, nb=columns, kb=1, user_bytes=2, meta_bytes=0,
                           base=base, sweep_limit=8, thresholds=[1] * 8,
                           name=f"short{columns}")


@cocotb.test()
async def test_short_codes(dut):
    """Codes of two and three block columns, decoded sweep after sweep."""
    bench = await bench_for(dut, "short_codes")
    for index, columns in enumerate((2, 3)):
        bench.write_bank(index, 1, short_code(columns), gen=40 + index)
    jobs = []
    for index in range(2):
        code = bench.banks[(index, 1)][0]
        for rber in (0.0, 0.01, 0.02, 0.03, 0.05):
            x, _, _ = encoder.random_codeword(code, bench.np_rng)
            y = channel.bsc(x, rber, bench.np_rng)
            jobs.append(bench.make_job(len(jobs) + 70, index, 1, y, codeword=x))
    for job in jobs:
        bench.submit(job)
    await bench.wait_all(bench.budget(jobs, factor=8))
    await bench.settle()
    bench.report()


@cocotb.test()
async def test_success_in_last_sweep(dut):
    """Decodes that the model ends with success in their last allowed sweep, so the zero
    syndrome is found while the pipeline drains after the sweep limit."""
    bench = await bench_for(dut, "last_sweep")
    jobs = []
    for index, limit in enumerate((2, 3)):
        code = load_profile("z64").copy()
        code.sweep_limit = limit
        bench.write_bank(index, 0, code, gen=50 + index)
        found = 0
        for attempt in range(600):
            x, _, _ = encoder.random_codeword(code, bench.np_rng)
            y = channel.bsc(x, (2e-3, 5e-3, 1e-2)[attempt % 3], bench.np_rng)
            job = bench.make_job(len(jobs) + 90, index, 0, y, codeword=x)
            if job.expected.success and job.expected.sweeps == limit:
                jobs.append(job)
                found += 1
            if found == 4:
                break
        assert found == 4, f"the model ends too few decodes in sweep {limit}"
    for job in jobs:
        bench.submit(job)
    await bench.wait_all(bench.budget(jobs, factor=8))
    await bench.settle()
    bench.report()
