import numpy as np

from kyl_model import encoder, profile_gen
from kyl_model.profile import Profile
from soft_core_env import (FREE, SoftCoreBench, codeword, iteration_estimate, one_sense_llr,
                           three_sense_llr)

SHIPPED = ["z64", "z128", "production", "heavy"]
ITERATION_LIMIT = 760

# watchdog of a whole test, about a million cycles
TEST_LIMIT_NS = 2_500_000


async def bench_for(dut, name, **options):
    bench = SoftCoreBench(dut, name, **options)
    await bench.start()
    return bench


async def run_jobs(bench, placed, margin=4000):
    for job, ctx in placed:
        bench.submit(job, ctx)
    await bench.wait_all(bench.budget_cycles([job for job, _ in placed], margin))
    await bench.settle()


def noisy_llr(bench, profile, x, rber, sense):
    if rber == 0:
        return one_sense_llr(bench, profile, x, 0)
    if sense == 3:
        return three_sense_llr(bench, profile, x, rber)
    return one_sense_llr(bench, profile, x, rber)


def long_job(bench, job_id, prof_index, bank, host, at_least, rber=2.5e-2, budget=30,
             fail=None, tries=80):
    """A job whose model decode runs at least at_least iterations, and fails when fail is set.

    The error rate moves after every miss, down when the decode fails against the wish and up
    when it ends too early.
    """
    profile = bench.banks[(prof_index, bank)][0]
    for _ in range(tries):
        x = codeword(bench, profile)
        llr = one_sense_llr(bench, profile, x, rber, magnitude=bench.rng.randint(4, 9))
        job = bench.make_job(job_id, prof_index, bank, llr, budget, host, codeword=x)
        if fail is False and not job.expected.success:
            rber *= 0.85
            continue
        if job.expected.iterations < at_least:
            rber *= 1.1
            continue
        if fail and job.expected.success:
            rber *= 1.1
            continue
        return job
    raise AssertionError(f"no stimulus runs {at_least} iterations on {profile.name}")


async def switch_to(bench, ctx):
    """Switch once the context holds its job, because a switch to a free context only holds the
    background context beside it back while it is repeated."""
    await bench.wait_until(lambda: bench.states[ctx] != FREE, 4000, f"load into context {ctx}")
    bench.pulse("switch", ctx)


def single_layer_profile(rng, z, extra=None, shared=None, max_n=6000):
    """Random profile with extra layers of one circulant, and a codeword builder.

    shared, when given, is a pair of flags: whether the column of each added layer is also in
    the layer before it and in the layer after it.
    """
    while True:
        base_profile = profile_gen.random_profile(rng, z=z)
        if base_profile.n <= max_n and base_profile.mb < 19:
            break
    extra = extra or int(rng.integers(1, 3))
    base = list(base_profile.base)
    soft_list = list(base_profile.soft_list)
    columns = []
    for index in range(extra):
        row = base_profile.mb + index
        shift = int(rng.integers(z))
        layers = []
        for position, (r, c, _) in enumerate(soft_list):
            if not layers or layers[-1][0] != r:
                layers.append((r, set(), position))
            layers[-1][1].add(c)
        choices = []
        for number, (_, before, _) in enumerate(layers):
            after = layers[(number + 1) % len(layers)][1]
            cut = layers[number + 1][2] if number + 1 < len(layers) else len(soft_list)
            for column in range(base_profile.kb):
                if column in columns:
                    continue
                flags = (column in before, column in after)
                if shared is None or flags == tuple(shared):
                    choices.append((cut, column))
        if not choices:
            raise ValueError("no place for a layer of one circulant with that sharing")
        cut, column = choices[int(rng.integers(len(choices)))]
        columns.append(column)
        base.append((row, column, shift))
        soft_list = soft_list[:cut] + [(row, column, shift)] + soft_list[cut:]
    profile = Profile(z=z, mb=base_profile.mb + extra, nb=base_profile.nb, kb=base_profile.kb,
                      user_bytes=base_profile.user_bytes, meta_bytes=base_profile.meta_bytes,
                      base=base, ms_offset=int(rng.integers(0, 8)), soft_list=soft_list,
                      name="single_layers")
    profile.check()

    def make_codeword(np_rng):
        info = np_rng.integers(0, 2, base_profile.k, dtype=np.uint8)
        for column in columns:
            info[column * z:(column + 1) * z] = 0
        x = encoder.encode_info(base_profile, info)
        assert encoder.check(profile, x)
        return x

    return profile, make_codeword


async def start_background(bench, job, ctx, iterations_before):
    bench.submit(job, ctx)
    await bench.wait_until(lambda: job.started_at is not None, 4 * job.profile.nb + 2000,
                           f"start of job {job.job}")
    if iterations_before:
        await bench.wait_iterations(job, iterations_before,
                                    (iterations_before + 1) * iteration_estimate(job.profile) +
                                    500)


def measure_interval(job):
    cycles = job.iteration_cycles
    return sorted({b - a for a, b in zip(cycles, cycles[1:])})
