import cocotb

from kyl_bench import load_profile
from soft_core_env import codeword, one_sense_llr
from soft_core_jobs import TEST_LIMIT_NS, bench_for


def corrected_job(bench, job_id, prof_index, bank, host):
    """A job that the model corrects, so that its output is compared with the model bit for
    bit."""
    profile = bench.banks[(prof_index, bank)][0]
    for _ in range(20):
        x = codeword(bench, profile)
        job = bench.make_job(job_id, prof_index, bank, one_sense_llr(bench, profile, x, 2e-3),
                             20, host=host, codeword=x)
        if job.expected.success:
            return job
    raise AssertionError(f"no stimulus that the model corrects on {profile.name}")


def answers_on(bench, line, since):
    return [cycle for cycle, seen, _ in bench.fill.answers if seen == line and cycle >= since]


def ends_on(bench, line, since):
    return [cycle for cycle, seen in bench.fill.ends if seen == line and cycle >= since]


def rises_on(bench, line, since):
    return [cycle for cycle, seen in bench.fill.rises if seen == line and cycle >= since]


def both_raised(bench):
    return bench.fill.raised == 0b11


def check_output(bench, case, jobs):
    for job in jobs:
        if job.finished_how != "output":
            bench.error(f"case {case}: job {job.job} ended by {job.finished_how}, expected its "
                        f"output")


def write_banks(bench, profiles, gen):
    """Both banks again under a new generation, so that every cache misses."""
    for prof_index, profile in enumerate(profiles):
        bench.write_bank(prof_index, prof_index, profile, gen=gen + prof_index)


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_host_line_beside_waiting_background(dut):
    """A background context whose fill waits unanswered leaves the other line free: a host load
    beside it raises its own line at its claim, is answered first and decodes before the
    background fill is answered, also when the background context was cancelled meanwhile."""
    bench = await bench_for(dut, "host_line_beside_background")
    profiles = [load_profile("z64"), load_profile("heavy")]
    job_id = 0
    for case, (background_ctx, cancelled) in enumerate([(0, False), (1, False), (0, True),
                                                       (1, True)]):
        host_ctx = 1 - background_ctx
        write_banks(bench, profiles, 10 * case + 1)
        background_bank = case & 1
        host_bank = 1 - background_bank
        since = bench.cycle

        # background claim, its line kept unanswered
        bench.fill.hold = {background_ctx}
        background = corrected_job(bench, job_id, background_bank, background_bank, host=0)
        host = corrected_job(bench, job_id + 1, host_bank, host_bank, host=1)
        job_id += 2
        if cancelled:
            background.outcome = "cancel"
            bench.submit(background, background_ctx, abort_after=3)
            await bench.wait_until(lambda: bench.load is None and not bench.load_queue, 2000,
                                   "aborted background load")
            bench.pulse("cancel", background_ctx)
            await bench.wait_job(background, 20)
        else:
            bench.submit(background, background_ctx)
            await bench.wait_until(lambda: background.loaded_at is not None, 2000,
                                   "background load")
        if not rises_on(bench, background_ctx, since):
            bench.error(f"case {case}: background line {background_ctx} never rose")

        # host load beside it, started while the background line still waits
        bench.submit(host, host_ctx)
        await bench.wait_until(lambda: host.started_at is not None, 4000, "start of the host job")
        if answers_on(bench, background_ctx, since):
            bench.error(f"case {case}: background line answered while the test held it")
        rises = rises_on(bench, host_ctx, host.load_started_at)
        if not rises or rises[0] >= host.loaded_at:
            bench.error(f"case {case}: host line {host_ctx} rose at {rises}, host load "
                        f"{host.load_started_at} to {host.loaded_at}")
        if not bench.fill.raised >> background_ctx & 1:
            bench.error(f"case {case}: background line {background_ctx} down before its answer")
        dut._log.info(f"case {case}: host load from {host.load_started_at}, line up at "
                      f"{rises[:1]}, answered at {answers_on(bench, host_ctx, since)}, started at "
                      f"{host.started_at}")

        # background fill last
        await bench.cycles(bench.rng.randint(0, 60))
        bench.fill.hold = set()
        await bench.wait_job(host, bench.budget_cycles([host]))
        await bench.wait_until(lambda: ends_on(bench, background_ctx, since), 2000,
                               "background fill")
        answered = answers_on(bench, background_ctx, since)
        if not answered or answered[0] <= host.started_at:
            bench.error(f"case {case}: background line answered at {answered}, host start at "
                        f"{host.started_at}")
        jobs = [host]
        if cancelled:
            # the fill into the emptied context leaves a complete cache of its tag
            follower = corrected_job(bench, job_id, background_bank, background_bank, host=1)
            job_id += 1
            answers_before = len(bench.fill.answers)
            bench.submit(follower, background_ctx)
            jobs.append(follower)
        else:
            jobs.append(background)
        await bench.wait_all(bench.budget_cycles(jobs))
        if cancelled and len(bench.fill.answers) != answers_before:
            bench.error(f"case {case}: the load after the cancel filled again, its tag is that "
                        f"of the fill that ended")
        check_output(bench, case, jobs)
    await bench.settle()
    bench.report()


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_answer_in_last_word_cycle(dut):
    """With both lines up, the second line is answered in the cycle of the last word of the
    first fill, in either order and for either class, and both contexts decode exactly."""
    bench = await bench_for(dut, "answer_in_last_word")
    profiles = [load_profile("z64"), load_profile("heavy")]
    ready_rate, chain_rate = bench.fill.ready_rate, bench.fill.chain_rate
    job_id = 0
    for case, (first, hosts) in enumerate([(0, (0, 1)), (1, (0, 1)), (0, (1, 0)), (1, (1, 0)),
                                           (0, (1, 1)), (1, (0, 0))]):
        second = 1 - first
        write_banks(bench, profiles, 10 * case + 1)
        since = bench.cycle

        # both lines up before either answer
        bench.fill.hold = {0, 1}
        jobs = []
        for ctx in range(2):
            bank = ctx ^ (case >> 1 & 1)
            jobs.append(corrected_job(bench, job_id, bank, bank, host=hosts[ctx]))
            bench.submit(jobs[-1], ctx)
            job_id += 1
        await bench.wait_until(lambda: both_raised(bench), 2000, "both lines")

        # first answer, then the second only in the cycle of the first fill's last word
        bench.fill.hold = {second}
        bench.fill.ready_rate = 1.0
        await bench.wait_until(lambda: answers_on(bench, first, since), 20, "first answer")
        bench.fill.hold = set()
        bench.fill.ready_rate = 0.0
        bench.fill.chain_rate = 1.0
        await bench.wait_until(lambda: answers_on(bench, second, since), 2000, "second answer")
        bench.fill.ready_rate, bench.fill.chain_rate = ready_rate, chain_rate

        ends = ends_on(bench, first, since)
        answered = answers_on(bench, second, since)
        if not ends or answered[0] != ends[0]:
            bench.error(f"case {case}: line {second} answered at {answered}, the fill of line "
                        f"{first} ended at {ends}")
        await bench.wait_all(bench.budget_cycles(jobs))
        check_output(bench, case, jobs)
    await bench.settle()
    bench.report()


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_host_fill_after_background_last_word(dut):
    """A host line up beside a background fill is answered in the cycle of that fill's last
    word, whether it rose before the background answer or while the background fill streamed,
    and the host job starts after its own fill and decodes exactly."""
    bench = await bench_for(dut, "host_after_background", fill_gap_rate=0.5)
    profiles = [load_profile("z64"), load_profile("heavy")]
    ready_rate, chain_rate = bench.fill.ready_rate, bench.fill.chain_rate
    job_id = 0
    for case, (background_ctx, streaming) in enumerate([(0, False), (1, False), (1, True),
                                                        (0, True)]):
        host_ctx = 1 - background_ctx
        write_banks(bench, profiles, 10 * case + 1)
        since = bench.cycle

        # the short heavy list loads and fills in the background while the host load follows
        background = corrected_job(bench, job_id, 1, 1, host=0)
        host = corrected_job(bench, job_id + 1, 0, 0, host=1)
        job_id += 2
        bench.fill.hold = {0, 1} if not streaming else {host_ctx}
        bench.fill.ready_rate = 1.0
        bench.submit(background, background_ctx)
        bench.submit(host, host_ctx)
        if not streaming:
            await bench.wait_until(lambda: both_raised(bench), 2000, "both lines")
            bench.fill.hold = {host_ctx}
        await bench.wait_until(lambda: answers_on(bench, background_ctx, since), 2000,
                               "background answer")
        bench.fill.hold = set()
        bench.fill.ready_rate = 0.0
        bench.fill.chain_rate = 1.0
        await bench.wait_until(lambda: answers_on(bench, host_ctx, since), 2000, "host answer")
        bench.fill.ready_rate, bench.fill.chain_rate = ready_rate, chain_rate

        background_answer = answers_on(bench, background_ctx, since)[0]
        background_end = ends_on(bench, background_ctx, since)
        host_answer = answers_on(bench, host_ctx, since)[0]
        rises = rises_on(bench, host_ctx, since)
        if not background_end or host_answer != background_end[0]:
            bench.error(f"case {case}: host line answered at {host_answer}, the background fill "
                        f"ended at {background_end}")
        if not rises:
            bench.error(f"case {case}: host line never rose")
        elif streaming and not background_answer < rises[0] < host_answer:
            bench.error(f"case {case} not reached: host line up at {rises[0]}, background "
                        f"answered at {background_answer}")
        elif not streaming and rises[0] >= background_answer:
            bench.error(f"case {case}: host line up at {rises[0]}, after the background answer "
                        f"at {background_answer}")
        dut._log.info(f"case {case}: background answered {background_answer}, last word "
                      f"{background_end}; host line up {rises[:1]}, answered {host_answer}")

        await bench.wait_all(bench.budget_cycles([background, host]))
        host_end = ends_on(bench, host_ctx, since)
        if not host_end or host.started_at <= host_end[0]:
            bench.error(f"case {case}: host job started at {host.started_at}, its fill ended "
                        f"at {host_end}")
        check_output(bench, case, [background, host])
    await bench.settle()
    bench.report()
