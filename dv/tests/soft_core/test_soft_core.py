import cocotb
import numpy as np

from kyl_bench import load_profile
from kyl_model import encoder, profile_gen, soft
from kyl_model.profile import Profile
from soft_core_env import (FREE, LOADED, RUNNING, SUSPENDED, SoftCoreBench, codeword,
                           gaussian_llr, iteration_estimate, one_sense_llr, three_sense_llr)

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
    """Switch once the context holds its job, because a switch to a free context is dropped."""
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


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_error_free_every_z(dut):
    """Error-free codewords of every Z are confirmed in the first iteration, on both contexts."""
    bench = await bench_for(dut, "error_free")
    placed = []
    for index, name in enumerate(SHIPPED):
        bench.write_bank(index, index & 1, load_profile(name), gen=index + 1)
    job_id = 0
    for index, name in enumerate(SHIPPED):
        profile = bench.banks[(index, index & 1)][0]
        for sense in (1, 3):
            x = codeword(bench, profile)
            llr = one_sense_llr(bench, profile, x, 0) if sense == 1 else \
                three_sense_llr(bench, profile, x, 1e-6, soft.LlrMap([0, 0], [9, 7, 4, 1, -1, -4,
                                                                              -7, -9]))
            job = bench.make_job(job_id, index, index & 1, llr, bench.rng.randint(1, 30),
                                 host=bench.rng.getrandbits(1), codeword=x)
            assert job.expected.success and job.expected.iterations == 1
            placed.append((job, job_id & 1))
            job_id += 1
    await run_jobs(bench, placed)
    bench.report()


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_noisy_every_z(dut):
    """Noisy codewords of every Z through one-sense and three-sense maps, budgets 1 to 30."""
    bench = await bench_for(dut, "noisy_every_z")
    for index, name in enumerate(["z64", "z128", "production"]):
        bench.write_bank(index, 0, load_profile(name), gen=7 + index)
    placed = []
    job_id = 0
    for index in range(3):
        profile = bench.banks[(index, 0)][0]
        for rber, sense in [(2e-3, 1), (5e-3, 1), (1.2e-2, 3), (4e-3, 3)]:
            x = codeword(bench, profile)
            llr = noisy_llr(bench, profile, x, rber, sense)
            budget = bench.rng.randint(1, 30) if job_id % 2 else bench.rng.randint(8, 30)
            job = bench.make_job(job_id, index, 0, llr, budget, host=bench.rng.getrandbits(1),
                                 codeword=x)
            placed.append((job, bench.rng.getrandbits(1)))
            job_id += 1
    outcomes = [(j.expected.success, j.expected.iterations) for j, _ in placed]
    dut._log.info(f"model outcomes (success, iterations): {outcomes}")
    await run_jobs(bench, placed)
    bench.report()


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_random_profiles(dut):
    """Random profiles within the commit limits, some with layers of one circulant."""
    bench = await bench_for(dut, "random_profiles")
    gen = 0
    job_id = 0
    for round_index in range(8):
        z = [64, 128, 256][round_index % 3]
        if round_index % 2:
            profile, make_codeword = single_layer_profile(bench.np_rng, z)
        else:
            profile = profile_gen.random_profile(bench.np_rng, z=z)

            def make_codeword(np_rng, profile=profile):
                return encoder.random_codeword(profile, np_rng)[0]
        prof_index, bank = bench.rng.randrange(4), bench.rng.randrange(2)
        gen = (gen + 1) % 256
        bench.write_bank(prof_index, bank, profile, gen=gen)
        bench.commit(prof_index, bank)
        placed = []
        for _ in range(2):
            x = make_codeword(bench.np_rng)
            sigma = bench.rng.choice([0.4, 0.55, 0.7])
            llr = gaussian_llr(bench, x, sigma, scale=bench.rng.choice([1.0, 1.5, 2.5]))
            job = bench.make_job(job_id, prof_index, bank, llr, bench.rng.randint(1, 30),
                                 host=bench.rng.getrandbits(1), codeword=x)
            placed.append((job, bench.rng.getrandbits(1)))
            job_id += 1
        dut._log.info(f"profile {profile.name} z {profile.z} mb {profile.mb} nb {profile.nb} "
                      f"circulants {profile.soft_count} offset {profile.ms_offset}, model "
                      f"{[(j.expected.success, j.expected.iterations) for j, _ in placed]}")
        await run_jobs(bench, placed)
    bench.report()


def hazard_order(profile, column):
    """Put column last in the layer before its one-circulant layer and first in the one after."""
    rows = []
    for row, _, _ in profile.soft_list:
        if not rows or rows[-1] != row:
            rows.append(row)
    single = next(row for row in rows
                  if [c for r, c, _ in profile.soft_list if r == row] == [column])
    place = rows.index(single)
    before, after = rows[place - 1], rows[(place + 1) % len(rows)]
    soft_list = list(profile.soft_list)
    for row, end in ((before, True), (after, False)):
        entry = next(e for e in soft_list if e[0] == row and e[1] == column)
        soft_list.remove(entry)
        positions = [i for i, e in enumerate(soft_list) if e[0] == row]
        soft_list.insert(positions[-1] + 1 if end else positions[0], entry)
    out = profile.copy()
    out.soft_list = soft_list
    out.check()
    return out


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_single_layer_shared_column(dut):
    """A layer of one circulant whose column the layer before writes last and the layer after
    reads first: the read after it must wait for its write-back."""
    bench = await bench_for(dut, "single_layer_shared", out_ready_rate=1.0)
    job_id = 0
    for index, z in enumerate([64, 128, 256, 64]):
        profile, make_codeword = single_layer_profile(bench.np_rng, z, extra=1,
                                                      shared=(True, True), max_n=12000)
        column = profile.base[-1][1] if profile.base[-1][0] == profile.mb - 1 else \
            next(c for r, c, _ in profile.base if r == profile.mb - 1)
        profile = hazard_order(profile, column)
        bench.write_bank(index, 0, profile, gen=index)
        placed = []
        for budget in (1, 2, 30):
            x = make_codeword(bench.np_rng)
            llr = gaussian_llr(bench, x, bench.rng.choice([0.5, 0.6]), 1.5)
            placed.append((bench.make_job(job_id, index, 0, llr, budget, host=1, codeword=x),
                           job_id & 1))
            job_id += 1
        dut._log.info(f"z {z} mb {profile.mb} nb {profile.nb} column {column}: model "
                      f"{[(j.expected.success, j.expected.iterations) for j, _ in placed]}")
        await run_jobs(bench, placed)
    bench.report()


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_budget_exhaustion(dut):
    """Budgets of 1 to 30 that run out: the count pass reports the exact weight."""
    bench = await bench_for(dut, "budget_exhaustion")
    profile = load_profile("heavy")
    bench.write_bank(3, 1, profile, gen=33)
    placed = []
    budgets = [1, 2, 3, 4, 5, 7, 10, 16, 23, 30]
    for job_id, budget in enumerate(budgets):
        for _ in range(200):
            x = codeword(bench, profile)
            llr = one_sense_llr(bench, profile, x, 5e-2, magnitude=bench.rng.randint(2, 12))
            job = bench.make_job(job_id, 3, 1, llr, budget, host=bench.rng.getrandbits(1),
                                 codeword=x)
            if not job.expected.success:
                break
        assert not job.expected.success, f"no failing stimulus for budget {budget}"
        placed.append((job, job_id & 1))
    dut._log.info("weights " + str([j.expected.syndrome_weight for j, _ in placed]))
    await run_jobs(bench, placed)
    bench.report()


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_count_pass_weight(dut):
    """With an offset of 7 and channel LLRs within 7 no message moves a posterior, so the count
    pass weighs the syndrome of the channel signs."""
    bench = await bench_for(dut, "count_pass_weight")
    profiles = [load_profile(name) for name in SHIPPED]
    profiles += [profile_gen.random_profile(bench.np_rng, z=z) for z in (64, 128, 256)]
    job_id = 0
    for index, base in enumerate(profiles):
        profile = base.copy()
        profile.ms_offset = 7
        prof_index, bank = index % 4, (index // 4) & 1
        bench.write_bank(prof_index, bank, profile, gen=100 + index)
        bench.commit(prof_index, bank)
        placed = []
        for case in range(2):
            x = codeword(bench, profile)
            if case == 0:
                llr = bench.np_rng.integers(-7, 8, profile.n)
            else:
                llr = np.where(x == 0, 7, -7)
                spots = bench.np_rng.choice(profile.n, int(bench.np_rng.integers(1, 6)),
                                            replace=False)
                llr[spots] = -llr[spots]
                llr[bench.np_rng.choice(profile.n, 8, replace=False)] = 0
            job = bench.make_job(job_id, prof_index, bank, llr, bench.rng.randint(1, 4),
                                 host=bench.rng.getrandbits(1), codeword=x)
            channel_weight = int(profile.syndrome((llr < 0).astype(np.uint8)).sum())
            assert job.expected.syndrome_weight == channel_weight and channel_weight > 0
            placed.append((job, case))
            job_id += 1
        dut._log.info(f"{profile.name} z {profile.z} mb {profile.mb} nb {profile.nb}: weights "
                      f"{[j.expected.syndrome_weight for j, _ in placed]}")
        await run_jobs(bench, placed)
    bench.report()


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_count_pass_success(dut):
    """A count pass that finds weight 0 reports success with the budget as its count."""
    bench = await bench_for(dut, "count_pass_success")
    names = ["heavy", "z64"]
    for index, name in enumerate(names):
        bench.write_bank(index, 0, load_profile(name), gen=index)
    placed = []
    for index in range(2):
        profile = bench.banks[(index, 0)][0]
        found = 0
        for _ in range(400):
            x = codeword(bench, profile)
            llr = one_sense_llr(bench, profile, x, bench.rng.choice([1e-2, 2e-2, 3e-2]),
                                magnitude=bench.rng.randint(2, 8))
            trace = []
            full = soft.decode_fixed(profile, llr, 30, trace=trace)
            # the budget ends at the first iteration after which H x = 0
            zero = [t for t, (_, weight) in enumerate(trace) if weight == 0]
            if not zero or not full.success:
                continue
            budget = zero[0] + 1
            job = bench.make_job(len(placed), index, 0, llr, budget,
                                 host=bench.rng.getrandbits(1), codeword=x)
            assert job.expected.success and job.expected.count_pass
            assert job.expected.iterations == budget
            placed.append((job, len(placed) & 1))
            found += 1
            if found == 2:
                break
    assert placed, "no stimulus ends its budget with H x = 0"
    dut._log.info(f"count pass successes at budgets {[j.budget for j, _ in placed]}")
    await run_jobs(bench, placed)
    bench.report()


def dense_profile(rng, z, rows, extra_columns, density):
    """Small dense profile whose lanes all see the same stimulus when each column's LLRs are
    alike, so one lane's behaviour decides the whole decode."""
    mb = int(rng.integers(*rows))
    nb = mb + int(rng.integers(*extra_columns))
    used = rng.random((mb, nb)) < density
    for row in range(mb):
        if used[row].sum() < 2:
            used[row, rng.choice(nb, 2, replace=False)] = True
    for column in range(nb):
        if not used[:, column].any():
            used[int(rng.integers(mb)), column] = True
    base = [(row, column, int(rng.integers(z))) for row in range(mb) for column in range(nb)
            if used[row, column]]
    order = [int(row) for row in rng.permutation(mb)]
    soft_list = [entry for row in order for entry in base if entry[0] == row]
    profile = Profile(z=z, mb=mb, nb=nb, kb=1, user_bytes=1, meta_bytes=0, base=base,
                      ms_offset=int(rng.integers(0, 4)), soft_list=soft_list, name="dense")
    profile.check()
    return profile


def column_llr(profile, values):
    return np.repeat(np.asarray(values, dtype=np.int64), profile.z)


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_kept_word_stop(dut):
    """The decode ends one iteration after its decisions first satisfy every check and delivers
    those decisions from the kept bank, while the confirming iteration has turned some signs."""
    bench = await bench_for(dut, "kept_word_stop")
    rng = bench.np_rng
    placed = []
    for index, z in enumerate([64, 128, 256, 64]):
        for _ in range(4000):
            profile = dense_profile(rng, z, (2, 5), (1, 5), 0.6)
            llr = column_llr(profile, rng.integers(-15, 16, profile.nb))
            result = soft.decode_fixed(profile, llr, 30)
            if result.success and not result.count_pass and \
                    ((result.posteriors < 0) != result.x).any():
                break
        else:
            raise AssertionError(f"no stimulus whose confirming iteration turns signs at z {z}")
        bench.write_bank(index, 1, profile, gen=40 + index)
        bench.commit(index, 1)
        job = bench.make_job(index, index, 1, llr, 30, host=bench.rng.getrandbits(1))
        turned = int(((result.posteriors < 0) != result.x).sum())
        dut._log.info(f"z {z} mb {profile.mb} nb {profile.nb}: kept word after iteration "
                      f"{result.iterations - 1}, {turned} signs turned in the next")
        placed.append((job, index & 1))
    await run_jobs(bench, placed)
    bench.report()


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_saturated_posteriors(dut):
    """Words whose result depends on a saturated posterior being taken as Q unchanged, through
    count-pass weights, iteration counts and decisions."""
    bench = await bench_for(dut, "saturated_posteriors")
    rng = bench.np_rng
    placed = []
    tries = 0
    for index, z in enumerate([64, 128, 256]):
        for _ in range(600):
            tries += 1
            profile = dense_profile(rng, z, (4, 9), (2, 9), 0.5)
            values = np.where(rng.random(profile.nb) < 0.75, 15, rng.integers(-15, 6, profile.nb))
            llr = column_llr(profile, values)
            budget = int(rng.integers(2, 31))
            held = soft.decode_fixed(profile, llr, budget)
            plain = soft.decode_fixed(profile, llr, budget, hold_saturated=False)
            if (held.success, held.iterations, held.syndrome_weight) != \
                    (plain.success, plain.iterations, plain.syndrome_weight) or \
                    (held.x != plain.x).any():
                break
        else:
            continue
        bench.write_bank(index, 0, profile, gen=50 + index)
        bench.commit(index, 0)
        job = bench.make_job(index, index, 0, llr, budget, host=bench.rng.getrandbits(1))
        dut._log.info(f"z {z} mb {profile.mb} nb {profile.nb} budget {budget}: model "
                      f"{(held.success, held.iterations, held.syndrome_weight)}, without the "
                      f"rule {(plain.success, plain.iterations, plain.syndrome_weight)}")
        placed.append((job, index & 1))
    assert placed, f"no stimulus in {tries} tells the saturated-posterior rule apart"
    await run_jobs(bench, placed)
    bench.report()


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_yield_meets_kept_word(dut):
    """A yield waiting at the end of the iteration that confirms the kept word is dropped and the
    decode succeeds."""
    bench = await bench_for(dut, "yield_kept", out_ready_rate=1.0, return_ready_rate=1.0)
    profile = load_profile("heavy")
    bench.write_bank(0, 0, profile, gen=21)
    for case in range(3):
        job = long_job(bench, case, 0, 0, host=case & 1, at_least=3, rber=3e-2, fail=False)
        while job.expected.count_pass:
            job = long_job(bench, case, 0, 0, host=case & 1, at_least=3, rber=3e-2, fail=False)
        await start_background(bench, job, case & 1, job.expected.iterations - 1)
        await bench.cycles(5)
        bench.pulse("yield", case & 1)
        await bench.wait_job(job, 3 * iteration_estimate(profile) + 500)
        if job.finished_how != "output":
            bench.error(f"job {job.job}: yield in its confirming iteration ended it by "
                        f"{job.finished_how}, expected its output")

        # the dropped yield must not reach the next job of that context
        x = codeword(bench, profile)
        follower = bench.make_job(10 + case, 0, 0, one_sense_llr(bench, profile, x, 3e-3), 30,
                                  host=1, codeword=x)
        bench.submit(follower, case & 1)
        await bench.wait_job(follower, bench.budget_cycles([follower]))
    await bench.settle()
    bench.report()


def measure_interval(job):
    cycles = job.iteration_cycles
    return sorted({b - a for a, b in zip(cycles, cycles[1:])})


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_iteration_length(dut):
    """Iteration length of every shipped Z measured at iteration_done, against 760 cycles."""
    bench = await bench_for(dut, "iteration_length", out_ready_rate=1.0, result_ready_rate=1.0)
    figures = {}
    for index, name in enumerate(["production", "z128", "z64"]):
        bench.write_bank(index, 0, load_profile(name), gen=index)
        job = long_job(bench, index, index, 0, host=1, at_least=6)
        bench.submit(job, 0)
        await bench.wait_job(job, bench.budget_cycles([job]))
        intervals = measure_interval(job)
        figures[name] = intervals
        dut._log.info(f"{name}: iteration lengths {intervals} cycles over "
                      f"{len(job.iteration_cycles)} iterations, first pass from load end "
                      f"{job.iteration_cycles[0] - job.loaded_at if job.loaded_at else None}")
        if len(intervals) != 1:
            bench.error(f"{name}: iteration length varies: {intervals}")
        if not intervals or max(intervals) >= ITERATION_LIMIT:
            bench.error(f"{name}: iteration length {intervals} not under {ITERATION_LIMIT} cycles")
    await bench.settle()
    bench.report()


async def start_background(bench, job, ctx, iterations_before):
    bench.submit(job, ctx)
    await bench.wait_until(lambda: job.started_at is not None, 4 * job.profile.nb + 2000,
                           f"start of job {job.job}")
    if iterations_before:
        await bench.wait_iterations(job, iterations_before,
                                    (iterations_before + 1) * iteration_estimate(job.profile) +
                                    500)


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_preemption_resume(dut):
    """A host context takes over at an iteration end and the background job resumes exactly."""
    bench = await bench_for(dut, "preemption_resume", out_ready_rate=1.0, result_ready_rate=1.0)
    profile = load_profile("production")
    bench.write_bank(0, 0, profile, gen=5)
    small = load_profile("z64")
    bench.write_bank(1, 1, small, gen=6)

    # uninterrupted iteration length first
    reference = long_job(bench, 90, 0, 0, host=0, at_least=4)
    bench.submit(reference, 0)
    await bench.wait_job(reference, bench.budget_cycles([reference]))
    period = measure_interval(reference)
    dut._log.info(f"production iteration length {period}")

    latencies = []
    for case, (prof_index, bank, fail) in enumerate([(0, 0, True), (1, 1, False), (0, 0, False)]):
        background = long_job(bench, 10 + case, 0, 0, host=0, at_least=8, fail=fail)
        host_profile = bench.banks[(prof_index, bank)][0]
        x = codeword(bench, host_profile)
        host = bench.make_job(20 + case, prof_index, bank,
                              one_sense_llr(bench, host_profile, x, 3e-3), 30, host=1,
                              codeword=x)
        await start_background(bench, background, case & 1, 2 + case)
        await bench.cycles(bench.rng.randint(5, 300))
        host_ctx = 1 - (case & 1)
        bench.submit(host, host_ctx)
        await bench.wait_until(lambda: host.loaded_at is not None, 4 * host_profile.nb + 500,
                               "host load")
        await bench.wait_until(lambda: not bench.fill.queue, 2000, "fill of the host context")
        await bench.cycles(2)
        switch_at = bench.cycle
        suspended_after = background.iterations_seen
        bench.pulse("switch", host_ctx)
        await bench.wait_until(lambda: host.started_at is not None, 2 * ITERATION_LIMIT,
                               "start of the host context")
        latency = host.started_at - switch_at
        latencies.append(latency)
        await bench.cycles(3)
        if bench.states[case & 1] != SUSPENDED and not background.done.is_set():
            bench.error(f"background context {bench.state_text(bench.states)} while the host "
                        f"job runs")
        await bench.wait_all(bench.budget_cycles([background, host]))
        dut._log.info(f"case {case}: switch after background iteration {suspended_after + 1} "
                      f"started the host in {latency} cycles; background ran "
                      f"{background.iterations_seen} iterations, model "
                      f"{background.expected.iterations}, ended by {background.finished_how}")
        if period and latency > max(period) + 2:
            bench.error(f"host start {latency} cycles after the switch, iteration "
                        f"length {max(period)}")

        # no cycle lost at the switch
        if background.iteration_cycles and host.iteration_cycles and period:
            before = [c for c in background.iteration_cycles if c <= host.iteration_cycles[0]]
            gap = host.iteration_cycles[0] - before[-1]
            host_period = measure_interval(host) or period
            if host_profile is profile and gap != period[0]:
                bench.error(f"switch cost: host's first iteration ended {gap} cycles after the "
                            f"background's, iteration length {period[0]}")
            dut._log.info(f"case {case}: first host iteration ended {gap} cycles after the "
                          f"suspended background iteration; host iteration length "
                          f"{host_period}")
    dut._log.info(f"switch to host start latencies {latencies}")
    await bench.settle()
    bench.report()


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_switch_waits_for_load(dut):
    """A switch to a context still loading holds the core until the load ends."""
    bench = await bench_for(dut, "switch_waits_for_load", load_gap_rate=0.5)
    profile = load_profile("z64")
    bench.write_bank(2, 0, profile, gen=1)
    background = long_job(bench, 1, 2, 0, host=0, at_least=6)
    x = codeword(bench, profile)
    host = bench.make_job(2, 2, 0, one_sense_llr(bench, profile, x, 2e-3), 20, host=1,
                          codeword=x)
    await start_background(bench, background, 0, 1)
    bench.submit(host, 1)
    await bench.wait_until(lambda: bench.loading(1), 500, "host load start")
    bench.pulse("switch", 1)
    seen_before = background.iterations_seen

    def no_background_pass():
        if host.loaded_at is None and background.iterations_seen > seen_before + 1:
            bench.error("the background context ran on while the switch waited for a load")
            bench.watchers.remove(no_background_pass)
    bench.watchers.append(no_background_pass)
    await bench.wait_all(bench.budget_cycles([background, host]))
    if no_background_pass in bench.watchers:
        bench.watchers.remove(no_background_pass)
    await bench.settle()
    bench.report()


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_repeated_preemptions(dut):
    """A background decode suspended by several host jobs in turn ends as if never stopped."""
    bench = await bench_for(dut, "repeated_preemptions")
    bench.write_bank(0, 1, load_profile("z128"), gen=11)
    bench.write_bank(1, 0, load_profile("heavy"), gen=12)
    background = long_job(bench, 50, 0, 1, host=0, at_least=12, rber=3e-2)
    await start_background(bench, background, 0, 1)
    hosts = []
    for index in range(5):
        prof_index, bank = [(0, 1), (1, 0)][index % 2]
        profile = bench.banks[(prof_index, bank)][0]
        x = codeword(bench, profile)
        rber = bench.rng.choice([0.0, 3e-3, 8e-3])
        host = bench.make_job(60 + index, prof_index, bank, one_sense_llr(bench, profile, x, rber),
                              bench.rng.randint(1, 30), host=1, codeword=x)
        hosts.append(host)
        bench.submit(host, 1)
        if bench.rng.random() < 0.5:
            await bench.wait_until(lambda: host.loaded_at is not None, 2000, "host load")
        await switch_to(bench, 1)
        await bench.wait_job(host, bench.budget_cycles([host]) + 2 * ITERATION_LIMIT)
        if background.done.is_set():
            break
        await bench.cycles(bench.rng.randint(0, 400))
    await bench.wait_all(bench.budget_cycles([background] + hosts))
    dut._log.info(f"background: {background.iterations_seen} iterations, model "
                  f"{background.expected.iterations}, success {background.expected.success}, "
                  f"{len(hosts)} host jobs")
    await bench.settle()
    bench.report()


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_yield_iteration_end(dut):
    """A yield stops a running context at its iteration end and hands its job back."""
    bench = await bench_for(dut, "yield_iteration_end")
    profile = load_profile("z64")
    bench.write_bank(0, 0, profile, gen=2)
    for case in range(4):
        job = long_job(bench, case, 0, 0, host=case & 1, at_least=8)
        k = bench.rng.randint(1, 6)
        job.outcome = "return"
        await start_background(bench, job, case & 1, k - 1)
        await bench.cycles(5)
        bench.pulse("yield", case & 1)
        await bench.wait_job(job, 3 * iteration_estimate(profile) + 1000)
        if job.iterations_seen != k:
            bench.error(f"job {job.job}: yield in iteration {k} returned after "
                        f"{job.iterations_seen} iterations")

        # the job comes back later from its channel LLRs with a fresh count
        job.outcome = "decode"
        bench.submit(job, 1 - (case & 1))
        await bench.wait_job(job, bench.budget_cycles([job]))
    await bench.settle()
    bench.report()


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_yield_loaded_suspended_loading(dut):
    """A yield of a loaded or suspended context acts at once, of a loading one at its end."""
    bench = await bench_for(dut, "yield_states")
    profile = load_profile("heavy")
    bench.write_bank(1, 1, profile, gen=3)
    background = long_job(bench, 1, 1, 1, host=0, at_least=20, rber=4e-2)
    await start_background(bench, background, 0, 1)

    # loaded beside a running context
    x = codeword(bench, profile)
    loaded = bench.make_job(2, 1, 1, one_sense_llr(bench, profile, x, 1e-3), 10, host=1)
    loaded.outcome = "return"
    bench.submit(loaded, 1)
    await bench.wait_until(lambda: bench.states[1] == LOADED, 2000, "context 1 loaded")
    bench.pulse("yield", 1)
    await bench.wait_job(loaded, 20)

    # loading: the yield takes effect when the load ends
    loading = bench.make_job(3, 1, 1, one_sense_llr(bench, profile, x, 1e-3), 10, host=1)
    loading.outcome = "return"
    bench.submit(loading, 1)
    await bench.wait_until(lambda: bench.loading(1), 2000, "context 1 loading")
    bench.pulse("yield", 1)
    await bench.wait_job(loading, 4 * profile.nb + 200)
    if loading.loaded_at is None or loading.finished_at < loading.loaded_at:
        bench.error("a loading context was handed back before its load ended")

    # suspended behind a host job
    host = bench.make_job(4, 1, 1, one_sense_llr(bench, profile, x, 5e-3), 30, host=1)
    bench.submit(host, 1)
    await switch_to(bench, 1)
    await bench.wait_until(lambda: bench.states[0] == SUSPENDED, 4 * iteration_estimate(profile),
                           "background suspended")
    if not background.done.is_set():
        background.outcome = "return"
        bench.pulse("yield", 0)
        await bench.wait_job(background, 200)
        if bench.states[1] != RUNNING and not host.done.is_set():
            bench.error("the host context stopped when the suspended one was handed back")
    await bench.wait_all(bench.budget_cycles([host]))
    await bench.settle()
    bench.report()


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_count_pass_preemption_point(dut):
    """A yield that meets the start of the count pass hands the job back, one during the count
    pass is dropped, and a switch at its start suspends the context."""
    bench = await bench_for(dut, "count_pass_point", out_ready_rate=1.0, result_ready_rate=1.0)
    profile = load_profile("heavy")
    bench.write_bank(0, 0, profile, gen=9)
    budget = 4

    # yield during the last iteration: the job comes back without its count pass
    job = long_job(bench, 1, 0, 0, host=0, at_least=budget, rber=5e-2, budget=budget, fail=True)
    job.outcome = "return"
    await start_background(bench, job, 0, budget - 1)
    await bench.cycles(5)
    bench.pulse("yield", 0)
    await bench.wait_job(job, 3 * iteration_estimate(profile) + 500)
    if job.finished_how != "return":
        bench.error(f"yield in the last iteration ended the job by {job.finished_how}, expected "
                    f"it handed back at the count pass start")
    if job.iterations_seen != budget:
        bench.error(f"job {job.job} handed back after {job.iterations_seen} iterations, budget "
                    f"{budget}")

    # loaded again, a yield during its count pass is dropped and the result follows
    job.outcome = "decode"
    await start_background(bench, job, 1, budget)
    await bench.cycles(5)
    bench.pulse("yield", 1)
    await bench.wait_job(job, 2 * iteration_estimate(profile) + 500)
    if job.finished_how != "result":
        bench.error(f"yield during the count pass ended the job by {job.finished_how}, expected "
                    f"its result")

    # switch during the last iteration: suspended before the count pass, which runs on resume
    background = long_job(bench, 2, 0, 0, host=0, at_least=budget, rber=5e-2, budget=budget,
                          fail=True)
    x = codeword(bench, profile)
    host = bench.make_job(3, 0, 0, one_sense_llr(bench, profile, x, 2e-3), 30, host=1,
                          codeword=x)
    await start_background(bench, background, 0, budget - 1)
    bench.submit(host, 1)
    await bench.wait_until(lambda: host.loaded_at is not None, 2000, "host load")
    if background.iterations_seen == budget - 1:
        bench.pulse("switch", 1)
        await bench.wait_until(lambda: host.started_at is not None, 4 * ITERATION_LIMIT,
                               "host start")
        if bench.states[0] != SUSPENDED and not background.done.is_set():
            bench.error(f"background {bench.state_text(bench.states)} after a switch at its "
                        f"count pass start")
    else:
        bench.error("the host load took longer than an iteration, case not reached")
    await bench.wait_all(bench.budget_cycles([background, host]))
    if background.finished_how != "result" or background.finished_at < host.finished_at:
        bench.error(f"background ended by {background.finished_how} at {background.finished_at}, "
                    f"host at {host.finished_at}")
    await bench.settle()
    bench.report()


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_cancel(dut):
    """Cancel of a loading, a loaded and a suspended context frees it and leaves no output."""
    bench = await bench_for(dut, "cancel")
    profile = load_profile("z64")
    bench.write_bank(0, 1, profile, gen=4)

    # loading, with no other work
    x = codeword(bench, profile)
    job = bench.make_job(1, 0, 1, one_sense_llr(bench, profile, x, 2e-3), 10, host=1)
    job.outcome = "cancel"
    bench.submit(job, 0, abort_after=bench.rng.randint(1, profile.nb - 1))
    await bench.wait_until(lambda: bench.load is None and not bench.load_queue, 2000,
                           "aborted load")
    bench.pulse("cancel", 0)
    await bench.wait_job(job, 20)

    # the context loads again at once
    x = codeword(bench, profile)
    again = bench.make_job(2, 0, 1, one_sense_llr(bench, profile, x, 2e-3), 10, host=1,
                           codeword=x)
    bench.submit(again, 0)
    await bench.wait_job(again, bench.budget_cycles([again]))

    # loaded beside a running background job
    background = long_job(bench, 3, 0, 1, host=0, at_least=10)
    await start_background(bench, background, 0, 1)
    loaded = bench.make_job(4, 0, 1, one_sense_llr(bench, profile, x, 2e-3), 10, host=1)
    loaded.outcome = "cancel"
    bench.submit(loaded, 1)
    await bench.wait_until(lambda: bench.states[1] == LOADED, 2000, "context 1 loaded")
    bench.pulse("cancel", 1)
    await bench.wait_job(loaded, 20)

    # suspended behind a host job
    x = codeword(bench, profile)
    host = bench.make_job(5, 0, 1, one_sense_llr(bench, profile, x, 6e-3), 30, host=1,
                          codeword=x)
    bench.submit(host, 1)
    await switch_to(bench, 1)
    await bench.wait_until(lambda: bench.states[0] == SUSPENDED or background.done.is_set(),
                           4 * iteration_estimate(profile) + 2000, "background suspended")
    if not background.done.is_set():
        background.outcome = "cancel"
        bench.pulse("cancel", 0)
        await bench.wait_job(background, 20)
    await bench.wait_all(bench.budget_cycles([host]))

    # loading beside a running context
    runner = long_job(bench, 6, 0, 1, host=1, at_least=6)
    bench.submit(runner, 0)
    x = codeword(bench, profile)
    partial = bench.make_job(7, 0, 1, one_sense_llr(bench, profile, x, 2e-3), 10, host=0)
    partial.outcome = "cancel"
    bench.submit(partial, 1, abort_after=bench.rng.randint(1, profile.nb - 1))
    await bench.wait_until(lambda: bench.load is None and not bench.load_queue, 4000,
                           "aborted load")
    bench.pulse("cancel", 1)
    await bench.wait_all(bench.budget_cycles([runner]))
    await bench.settle()
    bench.report()


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_loads_open_after_yield(dut):
    """With no drain input, a load opens into every free context: a yielded background job comes
    back and the context loads a host job at once, while the other context keeps running."""
    bench = await bench_for(dut, "loads_after_yield")
    profile = load_profile("heavy")
    bench.write_bank(2, 1, profile, gen=8)
    background = long_job(bench, 1, 2, 1, host=0, at_least=10, rber=4e-2)
    runner = long_job(bench, 2, 2, 1, host=1, at_least=6, rber=4e-2)
    await start_background(bench, background, 0, 1)
    bench.submit(runner, 1)
    background.outcome = "return"
    bench.pulse("yield", 0)
    await bench.wait_job(background, 3 * iteration_estimate(profile) + 500)
    x = codeword(bench, profile)
    host = bench.make_job(3, 2, 1, one_sense_llr(bench, profile, x, 2e-3), 10, host=1,
                          codeword=x)
    bench.submit(host, 0)
    await bench.wait_until(lambda: host.loaded_at is not None, 4 * profile.nb + 200,
                           "load into the freed context")

    # the returned job loads again and decodes from its channel LLRs
    background.outcome = "decode"
    bench.submit(background, 0)
    await bench.wait_all(bench.budget_cycles([background, runner, host]))
    await bench.settle()
    bench.report()


def suspended_job(bench, job_id, prof_index, bank, fail):
    return long_job(bench, job_id, prof_index, bank, host=0, at_least=6, rber=4e-2, fail=fail)


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_suspended_counts(dut):
    """Results, returns and outputs carry the cycles their context spent suspended since its
    load, over one or more suspensions, and zero for a job never suspended."""
    bench = await bench_for(dut, "suspended_counts")
    profile = load_profile("heavy")
    small = load_profile("z64")
    bench.write_bank(0, 0, profile, gen=1)
    bench.write_bank(1, 0, small, gen=2)
    for case, ending in enumerate(["output", "result", "return"]):
        background = suspended_job(bench, 10 + case, 0, 0, fail=(ending == "result"))
        ctx = case & 1
        await start_background(bench, background, ctx, 1)
        hosts = []
        for turn in range(1 + (case == 0)):
            x = codeword(bench, small)
            host = bench.make_job(20 + 2 * case + turn, 1, 0,
                                  one_sense_llr(bench, small, x, bench.rng.choice([0.0, 4e-3])),
                                  30, host=1, codeword=x)
            hosts.append(host)
            bench.submit(host, 1 - ctx)
            await switch_to(bench, 1 - ctx)
            await bench.wait_until(lambda: bench.states[ctx] == SUSPENDED or
                                   background.done.is_set(), 4 * iteration_estimate(profile),
                                   "background suspended")
            if ending == "return" and not background.done.is_set():
                await bench.cycles(bench.rng.randint(1, 50))
                background.outcome = "return"
                bench.pulse("yield", ctx)
            await bench.wait_job(host, bench.budget_cycles([host]) + 2 * ITERATION_LIMIT)
        await bench.wait_all(bench.budget_cycles([background]))
        reported = {job: (how, seen) for job, how, seen in bench.reported_suspended}
        dut._log.info(f"case {case}: background ended by {background.finished_how}, suspended "
                      f"{reported.get(background.job)}; hosts "
                      f"{[reported.get(h.job) for h in hosts]}")
        if background.finished_how != ending and background.expected.iterations > 2:
            bench.error(f"case {case}: background ended by {background.finished_how}, expected "
                        f"{ending}")
        if reported.get(background.job, (None, 0))[1] == 0 and \
                background.finished_how in ("output", "result", "return"):
            bench.error(f"case {case}: background reported no suspended cycle")
        for host in hosts:
            if reported.get(host.job, (None, 0))[1] != 0:
                bench.error(f"host job {host.job} reported suspended cycles")
    await bench.settle()
    bench.report()


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_yield_and_switch_one_point(dut):
    """A yield of the running background context and a switch to the host context meet at one
    preemption point: the background job is handed back and the host context runs, or the core
    waits for the host load."""
    bench = await bench_for(dut, "yield_switch", return_ready_rate=1.0, out_ready_rate=1.0)
    profile = load_profile("heavy")
    bench.write_bank(0, 0, profile, gen=3)
    for case in range(2):
        ctx = case & 1
        waits = case == 1
        background = long_job(bench, 10 + case, 0, 0, host=0, at_least=8, rber=4e-2)
        background.outcome = "return"
        await start_background(bench, background, ctx, 2)
        x = codeword(bench, profile)
        host = bench.make_job(20 + case, 0, 0, one_sense_llr(bench, profile, x, 3e-3), 30,
                              host=1, codeword=x)
        seen_before = background.iterations_seen
        bench.submit(host, 1 - ctx)
        if waits:
            await bench.wait_until(lambda: bench.loading(1 - ctx), 500, "host load start")
        else:
            await bench.wait_until(lambda: host.loaded_at is not None, 4 * profile.nb + 500,
                                   "host load")
        bench.pulse("yield", ctx)
        bench.pulse("switch", 1 - ctx)
        await bench.wait_job(background, 2 * iteration_estimate(profile) + 500)
        if background.iterations_seen != seen_before + 1:
            bench.error(f"case {case}: background handed back after "
                        f"{background.iterations_seen - seen_before} more iterations, expected 1")
        await bench.wait_until(lambda: host.started_at is not None,
                               4 * profile.nb + 2 * ITERATION_LIMIT, "host start")
        if waits and host.loaded_at is not None and host.started_at < host.loaded_at:
            bench.error(f"case {case}: host started before its load ended")
        if not waits and host.started_at - background.finished_at > ITERATION_LIMIT:
            bench.error(f"case {case}: host started {host.started_at - background.finished_at} "
                        f"cycles after the background job was handed back")
        await bench.wait_job(host, bench.budget_cycles([host]))
    await bench.settle()
    bench.report()


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_repeated_requests(dut):
    """Yields and switches held for many cycles act once: a yield held through the pass, the
    hand-back and the free context that follows returns one job only, and a held switch to a
    running context is harmless."""
    bench = await bench_for(dut, "repeated_requests", return_ready_rate=0.3)
    profile = load_profile("heavy")
    bench.write_bank(0, 1, profile, gen=4)
    for case in range(2):
        ctx = case & 1
        job = long_job(bench, 10 + case, 0, 1, host=0, at_least=6, rber=4e-2)
        job.outcome = "return"
        other = long_job(bench, 20 + case, 0, 1, host=1, at_least=3, rber=4e-2)
        await start_background(bench, job, ctx, 1)
        bench.submit(other, 1 - ctx)

        # held from the middle of a pass until well after the context is free
        bench.pulse("yield", ctx, cycles=2 * iteration_estimate(profile))
        await bench.wait_job(job, 2 * iteration_estimate(profile) + 500)
        await bench.wait_until(lambda: not bench.pulses, 3 * iteration_estimate(profile),
                               "end of the held yield")
        if bench.states[ctx] != FREE:
            bench.error(f"case {case}: context {ctx} {bench.state_text(bench.states)} after "
                        f"its held yield")

        # the next job of that context is untouched
        follower = long_job(bench, 30 + case, 0, 1, host=case & 1, at_least=3, rber=4e-2)
        bench.submit(follower, ctx)
        await bench.wait_all(bench.budget_cycles([follower, other]))

    # a switch held on the running context and on the one beside it
    first = long_job(bench, 40, 0, 1, host=0, at_least=6, rber=4e-2)
    second = long_job(bench, 41, 0, 1, host=1, at_least=3, rber=4e-2)
    bench.submit(first, 0)
    await bench.wait_until(lambda: first.started_at is not None, 4 * profile.nb + 2000,
                           "first start")
    bench.pulse("switch", 0, cycles=3 * iteration_estimate(profile))
    bench.submit(second, 1)
    await bench.wait_until(lambda: second.loaded_at is not None, 4 * profile.nb + 2000,
                           "second load")
    bench.pulses.clear()
    bench.pulse("switch", 1, cycles=iteration_estimate(profile) * 2)
    await bench.wait_all(bench.budget_cycles([first, second]))
    bench.pulses.clear()
    await bench.settle()
    bench.report()


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_commit_drop_refill(dut):
    """Each context fills its own cache; a commit drops a cache of its bank, which refills."""
    bench = await bench_for(dut, "commit_refill")
    first = load_profile("z64")
    second = load_profile("heavy")
    bench.write_bank(1, 0, first, gen=3)

    async def run_one(job_id, ctx, profile, prof_index=1, bank=0):
        x = codeword(bench, profile)
        job = bench.make_job(job_id, prof_index, bank, one_sense_llr(bench, profile, x, 3e-3),
                             20, host=bench.rng.getrandbits(1), codeword=x)
        before = len(bench.fill.requests)
        await run_jobs(bench, [(job, ctx)])
        return len(bench.fill.requests) - before

    expectations = []
    expectations.append(("first load of context 0", await run_one(1, 0, first), 1))
    expectations.append(("same tag on context 0", await run_one(2, 0, first), 0))
    expectations.append(("first load of context 1", await run_one(3, 1, first), 1))
    bench.commit(1, 1)
    bench.commit(2, 0)
    expectations.append(("commit of other banks", await run_one(4, 0, first), 0))
    bench.commit(1, 0)
    await bench.cycles(3)
    expectations.append(("context 0 after the commit", await run_one(5, 0, first), 1))
    expectations.append(("context 1 after the commit", await run_one(6, 1, first), 1))
    bench.write_bank(1, 0, second, gen=4)
    bench.commit(1, 0)
    await bench.cycles(3)
    expectations.append(("rewritten bank", await run_one(7, 0, second), 1))
    bench.write_bank(1, 0, first, gen=5)
    expectations.append(("new generation without a commit", await run_one(8, 0, first), 1))
    for what, seen, want in expectations:
        if seen != want:
            bench.error(f"{what}: {seen} fill requests, expected {want}")
    bench.report()


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_reset_mid_decode(dut):
    """A reset during a decode and a load leaves no trace in the next jobs."""
    bench = await bench_for(dut, "reset_mid_decode")
    profile = load_profile("production")
    bench.write_bank(0, 0, profile, gen=1)
    background = long_job(bench, 1, 0, 0, host=0, at_least=4)
    await start_background(bench, background, 0, 1)
    x = codeword(bench, profile)
    bench.submit(bench.make_job(2, 0, 0, one_sense_llr(bench, profile, x, 2e-3), 10, host=1), 1)
    await bench.cycles(bench.rng.randint(10, 100))
    await bench.reset()
    placed = []
    for job_id in (3, 4):
        x = codeword(bench, profile)
        placed.append((bench.make_job(job_id, 0, 0, one_sense_llr(bench, profile, x, 4e-3),
                                      bench.rng.randint(5, 30), host=job_id & 1, codeword=x),
                       job_id & 1))
    await run_jobs(bench, placed)
    bench.report()


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_backpressure_mixed(dut):
    """Mixed traffic on both contexts with slow output, result and return ports."""
    bench = await bench_for(dut, "backpressure", out_ready_rate=0.2, result_ready_rate=0.2,
                            return_ready_rate=0.2, fill_gap_rate=0.6, load_gap_rate=0.3)
    for index, name in enumerate(["heavy", "z64"]):
        bench.write_bank(index, 1, load_profile(name), gen=index + 20)
    placed = []
    for job_id in range(8):
        prof_index = job_id % 2
        profile = bench.banks[(prof_index, 1)][0]
        x = codeword(bench, profile)
        llr = noisy_llr(bench, profile, x, bench.rng.choice([0.0, 5e-3, 3e-2]),
                        bench.rng.choice([1, 3]))
        placed.append((bench.make_job(job_id, prof_index, 1, llr, bench.rng.randint(1, 30),
                                      host=bench.rng.getrandbits(1), codeword=x),
                       bench.rng.getrandbits(1)))
    await run_jobs(bench, placed)
    bench.report()
