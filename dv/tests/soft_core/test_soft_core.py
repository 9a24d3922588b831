import cocotb
import numpy as np

from kyl_bench import load_profile
from kyl_model import encoder, profile_gen, soft
from kyl_model.profile import Profile
from soft_core_env import codeword, gaussian_llr, one_sense_llr, three_sense_llr
from soft_core_jobs import (measure_interval, start_background, bench_for, run_jobs, noisy_llr,
                            long_job, single_layer_profile, SHIPPED, ITERATION_LIMIT,
                            TEST_LIMIT_NS)


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_error_free_every_z(dut):
    """Error-free codewords of every Z are confirmed in the first iteration, on both contexts."""
    bench = await bench_for(dut, "error_free")
    placed = []
    for index, name in enumerate(SHIPPED):
        bench.write_bank(index, index & 1, load_profile(name), gen=index + 1)
    job_id = 0
    three_sense_map = soft.LlrMap([0, 0], [9, 7, 4, 1, -1, -4, -7, -9])
    for index, name in enumerate(SHIPPED):
        profile = bench.banks[(index, index & 1)][0]
        for sense in (1, 3):
            x = codeword(bench, profile)

            # the cell model can still misread a cell at this rate, so a read is drawn again
            # until every sign is right
            for _ in range(20):
                llr = one_sense_llr(bench, profile, x, 0) if sense == 1 else \
                    three_sense_llr(bench, profile, x, 1e-6, three_sense_map)
                if np.array_equal((llr < 0).astype(np.uint8), x):
                    break
                dut._log.info(f"{name}: three-sense read with a misread cell drawn again")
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
